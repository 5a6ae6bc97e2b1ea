Power
=====

Most of the demodulator's flops hold either a pipeline stage or a row of
per-carrier state, and both change only when a token passes. Such banks are
clocked through ``pzl_clock_gate`` instead of recirculating their value
through an enable multiplexer, so a bank without a token draws no clock
power. A disabled carrier produces no token, so with few carriers enabled
most gates stay closed.

Clock gating
------------

Every gated bank has one ``pzl_clock_gate`` whose enable is the valid of
the token that enters the bank, or the write enable of the row. The
registers behind a gate have no enable of their own. The gates in the tree
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Block
     - Banks
     - Gate enable
   * - ``pzl_ram_1r1w`` (flop view)
     - Each row, and the read register
     - Write of that row, ``rd_en``
   * - ``pzl_ram_1r1w`` (tile view)
     - Read and write clocks of each tile bank
     - ``rd_en`` and ``wr_en`` of the bank
   * - ``pzl_mf``
     - Each word of the coefficient table, coefficient fetch (``_s3``)
     - Coefficient write, stage valid
   * - ``pzl_mf_rail``
     - Stages ``_s1`` to ``_s12``
     - Stage valid
   * - ``pzl_ted``
     - Input, entry and output stages, normalizer side data and the mu = 1
       delay line
     - Stage valid
   * - ``pzl_ted``
     - Operand registers of ``pzl_cordic`` and ``pzl_ted_norm_recip``
     - Symbol valid and mu = 0, symbol valid and mu = -1
   * - ``pzl_ted_lock``, ``pzl_ted_loop``
     - Every stage
     - Stage valid
   * - ``pzl_ctx_apb``
     - Shadow registers of each carrier
     - Shadow write of that carrier

The operand registers of the two normalizers load only for tokens of their
own mu, so the data inside the CORDIC and the reciprocal normalizer stays
still for the other modes.

A gate in front of rows with an asynchronous reset is also open while
``rst_n`` is low. The flops reset without a clock in silicon, but a
simulator applies the reset only on an edge of ``rst_n`` or of the gated
clock, and a testbench may hold ``rst_n`` low from time zero.

Flops that run on ``clk`` are the valid bits of every stage, the slot
counter, control state and the APB interface. The stage banks of every
unit are gated. The CORDIC and ``pzl_ted_norm_recip`` still hold their
registers with enable multiplexers.

``pzl_gated_stage_checker`` (``pzl_gated_stage_open``) is bound to the
gated stage chains of ``pzl_ted`` and ``pzl_ted_lock``, and
``pzl_mf_rail_gate_checker`` (``pzl_mf_stage_gate_open``) to
``pzl_mf_rail``. Both fail when a token enters a stage whose gate enable is
low. ``pzl_gate_checker`` does the same for the stage banks of the
ingress, the interpolator, the matched filter's third stage and the
detector's entry, detector and loop stages.

Measurement
-----------

``make power`` synthesizes the large build, simulates the netlist and lets
OpenSTA compute the power from the simulated activity. It runs on
``POWER_CORES`` = 2 cores by default.

#. The top is synthesized with ``syn/config.mk`` and
   ``SYNTH_HIERARCHICAL=1``. The units stay modules through technology
   mapping, so every cell name starts with its unit instance.
   ``POWER_NETLIST=<file>`` skips this step and measures an existing
   netlist.
#. ``syn/power/netlist.sh`` flattens the netlist into an analysis view of
   cells only and a simulation view in which every cell is replaced by its
   liberty function. ``ICGx1_ASAP7_75t_R`` is modelled by
   ``syn/power/pzl_power_cells.v`` and the tiles by ``dv/tech``. Only the
   state nets of the simulation view are traced: the outputs of flops,
   latches, clock gates and tiles, and the ports.
#. The simulation view is compiled by Verilator with the harness
   ``syn/power/pzl_power_main.cpp``, which resets the block, applies the
   register writes of the scenario, streams its samples without a break and
   dumps a VCD of the window only. The VCD is written twice per cycle, in
   the low phase after the inputs change and after the rising edge.
#. ``syn/power/vcd_pins.py`` renames every net of the VCD to the cell pin
   that drives it, because OpenSTA annotates pins and carries the activity
   of a driver to its loads.
#. ``syn/power/activity.py`` evaluates every combinational cell of the
   analysis view from its liberty function over the whole window, starting
   from the traced values, and writes the time at one, the time at zero
   and the toggle count of each of their output pins to a SAIF file.
#. ``syn/power/power.tcl`` reads the typical-corner libraries, the analysis
   view and ``syn/constraints.sdc`` twice. The first run reads the VCD
   only, and the second reads the VCD and the SAIF. Each run writes the
   power reports and the origin of the activity of every driver pin.
#. ``syn/power/summary.py`` adds the instances up by unit for both runs.

The logic is evaluated with one bit per half cycle, so each net sees
exactly the zero-delay values a trace of that net in the Verilator
simulation would hold. ``activity.py`` fails the run when the computed
logic disagrees with the simulation. It compares the output of every flop
after each rising edge of its clock with the next state computed from its
inputs, and every output port driven by logic with its traced value. It
also fails on a cell without a liberty function, on a combinational loop
and on a state net missing from the VCD.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Driver pins
     - State nets run
     - Every net run
   * - Outputs of flops, latches, clock gates and tiles, and the ports
     - VCD
     - VCD
   * - Outputs of combinational cells
     - propagated by OpenSTA
     - SAIF from ``activity.py``

Input pins take the activity of the driver of their net. Propagation
assumes that the inputs of a gate switch independently, so it misses the
correlation between reconvergent paths, and the run of record is the one
with every net annotated. Tracing every net in Verilator instead was tried
on the large build of an earlier RTL, and its build did not finish.

A flat netlist from ``make synth-pzl_demod`` names its mapped logic cells
by number, not by unit. ``activity.py`` charges each such cell to the unit
that most of its loads belong to, or to the unit of its drivers when it
only drives output ports, and writes the choice to ``netlist/units.txt``,
which ``summary.py`` reads.

The two scenarios differ only in ``CFG.ENABLE``. In
``syn/power/cases/all.json`` every carrier is enabled, and in
``four.json`` only carriers 4, 12, 20 and 28, which carry BPSK at mu = 1,
QPSK at mu = 0, 8-PSK at mu = -1 and 16-APSK at mu = 1. Every carrier draws
its samples from its own seed, so the four carriers see the same traffic in
both runs. The stream holds 2,000 samples per carrier (64,000 cycles), and
the window covers cycles 40,000 to 44,095, after about 1,250 samples per
carrier, when every loop has settled.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output in ``build/power``
     - Contents
   * - ``summary.md``, ``summary.json``
     - The tables below, the step times and the file sizes
   * - ``all_total.rpt``, ``four_total.rpt``
     - ``report_power`` of the whole design, every net annotated
   * - ``all_state_total.rpt``, ``four_state_total.rpt``
     - The same with the state nets annotated
   * - ``*_instances.json``
     - Power of every instance
   * - ``*_origins.txt``, ``*_propagated.txt``
     - Driver pins by origin of their activity, and the names of those
       not annotated
   * - ``*_annotation.rpt``
     - ``report_activity_annotation`` of every pin
   * - ``all.saif``, ``four.saif``
     - Activity of the combinational outputs
   * - ``*.sim.log``, ``*.activity.log``, ``*.sta.log``
     - Output beats of the run, the checks of ``activity.py`` and the read
       times of OpenSTA
   * - ``steps.txt``
     - Exit status of every step

The steps below were timed on the large build with the flat netlist of
``syn/run.sh pzl_demod 32 2`` passed in with ``POWER_NETLIST``, on the RTL
of commit 8be8dcf (before the timing-loop, carrier-loop and interpolator
changes that followed it). The machine was shared, with a load of 12 to
20 on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Wall time
   * - Synthesis (``syn/run.sh pzl_demod 32 2``, 409,381 cells)
     - 4,049 s
   * - ``netlist.sh``, both views
     - 387 s
   * - Preparation of the cell functions (``activity.py``, once)
     - 33 s (342,996 combinational and 66,385 state cells)
   * - Verilator build of the simulation view
     - stopped after 2,814 s, not finished (see below)

The run on that RTL was stopped before it finished. Its Verilator build
was still compiling one 5.4 MB file of the simulation view
(``Vpzl_demod___024root__4.cpp``) after 1,960 s, while the whole build of
the earlier RTL took 1,464 s. The file holds one function of 46,765 lines
for the logic that follows the inputs (``_ico_comb__TOP__3``), which
``--output-split-cfuncs`` did not split. The simulation, ``activity.py`` and both
OpenSTA runs have therefore not been run on the large build, and the
figures below are still those of the earlier RTL with the state nets
annotated.

Results
-------

``build/power/summary.md`` holds the figures of the last run, with the
power in mW at the typical corner.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Run
     - Dynamic
     - Leakage
     - Total
   * - 32 of 32 carriers
     - 228.3
     - 4.4
     - 232.8
   * - 4 of 32 carriers
     - 43.8
     - 4.4
     - 48.2

The target is a dynamic power with 4 of 32 carriers enabled below 35% of
the figure with all 32 enabled. ``make power`` measured 19.2%, with the
state nets annotated and the logic propagated, on the RTL
from before the active configuration moved into per-carrier arrays and
before the stage banks of the ingress, carrier loop and demapper were
clock-gated (the run writes its commit to ``build/power/commit.txt``). It
has not been measured again on the current RTL. The
netlist was synthesized beforehand with the flow command of
``syn/power/run.sh`` and passed in with ``POWER_NETLIST``. In the
window 1,350 beats left the block with 32 carriers and 158 with 4.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - 32 of 32, dynamic mW
     - 4 of 32, dynamic mW
     - Ratio
   * - ``u_ingress``
     - 5.1
     - 1.4
     - 27.0%
   * - ``u_mf``
     - 119.3
     - 19.5
     - 16.3%
   * - ``u_interp``
     - 36.5
     - 5.0
     - 13.6%
   * - ``u_ted``
     - 15.4
     - 3.3
     - 21.1%
   * - ``u_cpr``
     - 18.6
     - 4.5
     - 24.5%
   * - ``u_demap``
     - 30.9
     - 8.6
     - 27.8%
   * - ``u_ctx``
     - 2.5
     - 1.6
     - 61.6%
   * - Top cells
     - 0.001
     - 0.001
     - 100%

Combinational cells carry 74% of the power with 32 carriers and 44% with
4, and all of their activity is propagated, so the ratio depends on the
independence assumption above. The figure must be measured again on the
current RTL with every net annotated.

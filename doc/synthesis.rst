Synthesis and timing
====================

The demodulator and each of its units are synthesized with the stock
OpenROAD flow on the ASAP7 platform and timed at the slow corner. The large
build (``NUM_CARRIERS`` = 32) is the reference for every number below. The
flow stops after synthesis, and OpenSTA then times the netlist against
``syn/constraints.sdc``. Because no cell is placed yet, the reported slacks
contain no wire delay and no clock skew, and they are an upper bound on what
layout will achieve.

Running
-------

``make synth`` synthesizes the top, the layout sub-blocks and the seven
units and prints a table of the results. ``make synth-<module>`` runs one of them, for example
``make synth-pzl_interp``. A unit takes a few minutes and the top about half
an hour. At most ``SYN_JOBS`` = 2 runs are in flight, and each passes at
most four cores to the flow. The flow is started without the jobserver of
``make synth``, because its rule for ``1_2_yosys.v`` and ``1_2_yosys.sdc``
would otherwise run synthesis twice at once on the same files.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target or file
     - Contents
   * - ``make synth``
     - All targets, then ``build/syn/summary_n32.md``
   * - ``make synth-units``
     - The layout sub-blocks and the units, without the top
   * - ``SYN_REUSE=1 syn/run.sh <module> 32 2``
     - The checks and timing again on an existing netlist
   * - ``build/syn/<module>_n32/``
     - ``result.json``, ``timing.txt``, ``setup_paths.rpt`` (five worst
       paths), ``setup_ends.rpt`` (50 worst endpoints) and the logs
   * - ``build/syn/results``, ``reports``, ``logs``
     - The flow's own outputs, one variant per module

Flow settings
-------------

``syn/config.mk`` serves every target. ``SYN_TOP`` selects the module and
``SYN_CARRIERS`` the parameter, which is passed through
``VERILOG_TOP_PARAMS``. The source list is ``rtl/pzl_demod.f``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, with ``SYNTHESIS`` defined, so ``pzl_clock_gate`` is the
       ``ICGx1_ASAP7_75t_R`` cell
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow maps with ABC afterwards against the slow
       libraries
   * - ``ADDER_MAP_FILE``
     - Empty. Adders are left to the generic carry logic and ABC
   * - ``CORNER``, ``CORNERS``
     - ``WC``, and ``WC BC`` for the later stages
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
       ``fakeregfile_128x64`` from the platform folders, added to
       ``WC_LIB_FILES`` and ``BC_LIB_FILES``
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 16384, so that the 1024-entry sine ROM (15,360 bits) can become logic
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2`` and ``fake.*``

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock ``clk`` period
     - 2,353 ps
     - ``clk``
   * - Input delay, maximum and minimum
     - 470 ps, 450 ps
     - Every input except ``clk`` and ``rst_n``
   * - Output delay, maximum and minimum
     - 470 ps, 0 ps
     - Every output
   * - False path
     - none
     - From ``rst_n``
   * - False path before placement
     - none
     - To every ``RESETN`` and ``SETN`` pin

The 470 ps input and output delays give each side of a unit boundary a fifth
of the period, so a unit on its own is timed as it will be in the top. The
port ``rst_n`` is asynchronous and passes through ``pzl_reset_sync``, so it
has no timing relation to ``clk``. In a unit run the port stands for the
synchronized reset.

The synchronized reset drives every flop with no buffer tree until
placement, so its recovery checks would measure only the unbuffered load
and would hide the data paths. ``syn/timing.tcl`` sets
``pzl_pre_placement`` before it reads the SDC, which cuts those checks.
The flow stages never set it, so recovery and removal are timed once the
reset tree is built.

Checks
------

A run fails when any of the following holds. The flow itself drops initial
values silently and only warns about latches and loops, so these are checked
separately on the elaborated RTL.

* An initial value is given to any signal.
* A latch is inferred, or a latch cell is in the netlist.
* The RTL or the netlist contains a combinational loop.
* A writable array of more than 4,096 bits is left to the flow instead of
  ``pzl_ram_1r1w``, or one register (all bits of one name) holds more.
* A ``pzl_ram_1r1w`` instance of more than 4,096 bits is not built from
  tiles, or the netlist has a different number of tiles than the RTL.
* The netlist has a different number of ``ICGx1_ASAP7_75t_R`` cells than
  there are ``pzl_clock_gate`` instances.
* A layout block has more than 40,000 cells, or the module has no layout
  plan in ``syn/check.py`` (see Layout blocks below).
* The worst setup slack is negative.

Results
-------

The tables below list the slow corner. Slack is the worst setup slack of
any path. Every figure was measured with ``make synth-<module>`` at the
stated ``SYN_CARRIERS``, on the module's RTL after per-carrier state moved
into ``pzl_ram_1r1w`` arrays, except where a note says otherwise. No path
fails at either size.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 7 7 9 37

   * - Module
     - Cells (32)
     - Flops (32)
     - Tiles
     - Gates
     - Slack (ps)
     - Cells (8), slack (ps)
   * - ``pzl_ingress``
     - 9,299
     - 1,605
     - 0
     - 73
     - 1,288
     - 5,810, 1,245
   * - ``pzl_mf_rail``
     - 34,494
     - 2,102
     - 0
     - 12
     - 669
     - 34,494, 669
   * - ``pzl_mf``
     - 82,165
     - 7,489
     - 21
     - 195
     - 849
     - 81,326, 840
   * - ``pzl_interp``
     - 28,912
     - 3,552
     - 5
     - 41
     - 719
     - 29,926, 878
   * - ``pzl_ted``
     - 83,111
     - 15,807
     - 0
     - 232
     - 784
     - not run
   * - ``pzl_cpr``
     - 51,727
     - 8,138
     - 4
     - 82
     - 531
     - 44,195, 812
   * - ``pzl_demap``
     - 116,494
     - 18,470
     - 0
     - 314
     - 660
     - not run
   * - ``pzl_demap_project``
     - 11,362
     - 786
     - 0
     - 3
     - 577
     - not run
   * - ``pzl_demap_maxlog``
     - 35,748
     - 2,505
     - 0
     - 8
     - 369
     - not run
   * - ``pzl_demap_est``
     - 25,434
     - 5,226
     - 0
     - 142
     - 1,072
     - not run
   * - ``pzl_demap_avg``
     - 16,213
     - 3,846
     - 0
     - 43
     - 689
     - not run
   * - ``pzl_ctx``
     - 54,218
     - 10,108
     - 4
     - 265
     - 559
     - 19,826, 793
   * - ``pzl_ctx_apb``
     - 31,068
     - 6,387
     - 0
     - 224
     - 871
     - 8,240, not recorded
   * - ``pzl_ctx_egress``
     - 6,075
     - 1,257
     - 4
     - 41
     - 1,124
     - 2,114, not recorded

The ``pzl_demap`` rows are from this version of the RTL, with the active
configuration in arrays, the stage clock gates and the metrics split in
two. Before this change ``pzl_demap`` had 113,574 cells, 16,971 flops, 195
clock gates and +665 ps at 32 carriers and 93,737 cells and +592 ps at 8.
The small build was not run again.

The 32-carrier rows were measured by one ``make synth`` on the current
RTL, with the active configuration of the interpolator, detector, carrier
loop and demapper in per-carrier arrays and every unit's stage banks gated.
The 8-carrier column is from the earlier RTL, and ``pzl_ted`` and the
demapper blocks were not synthesized at 8 carriers.

The passband Farrow filter, the folded frequency detector and the
half-symbol hop came after that run. The blocks below were synthesized
again on their own at 32 carriers, and the small build was synthesized
whole on the RTL before those three changes. The other rows, the top and
``pzl_ted`` as a whole were not run again. The hop state widens the lock
word of ``pzl_ted_lock`` to 154 bits, so at 32 carriers its array moves
from flop rows into tiles.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Block
     - Cells
     - Slack
     - Source
   * - ``pzl_interp``
     - 36,449
     - +579 ps
     - ``make synth-pzl_interp``
   * - ``pzl_interp_farrow``
     - 12,890
     - +901 ps
     - ``make synth-pzl_interp_farrow``
   * - ``pzl_cpr``
     - 61,314
     - +579 ps
     - ``make synth-pzl_cpr``
   * - ``pzl_cpr_detect``
     - 21,911
     - +1,209 ps
     - ``make synth-pzl_cpr_detect``
   * - ``pzl_ted_lock``
     - 13,995
     - +604 ps
     - ``make synth-pzl_ted_lock``
   * - ``pzl_demod``, 8 carriers
     - 327,931
     - +561 ps
     - ``make synth-pzl_demod SYN_CARRIERS=8``, RTL before the three changes

The Farrow filter's six constant taps are shift-add sums over their
canonical signed digits, which took it from 15,981 to 12,890 cells and
``pzl_interp`` from 42,287 to 36,449. The rest of ``pzl_cpr`` is 39,403
cells, 597 under the layout limit.

The whole large build (``make synth-pzl_demod``) came to 409,381 cells and
65,149 flops, with 34 tiles, 1,202 clock gates and +399 ps of slack (worst
path from ``paddr`` to a gap counter of ``pzl_ctx_stats``). Before the
active configuration moved into arrays it was 406,246 cells and 60,668
flops with 992 clock gates, and before the storage change 515,709 cells.
The configuration arrays are each below 4,096 bits and stay flop rows, and
the detector carries its loop configuration with the token to the loop
filter, which adds about 1,400 flops, so the move did not reduce the cell
count.

What remains in each unit is mostly datapath and pipeline.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Remaining cells at 32 carriers
   * - ``pzl_interp``
     - Two Farrow rails (``pzl_interp_farrow``, 12,890 cells each after the
       passband filter), the active step
       rows with their read multiplexer, the NCO and the queue
   * - ``pzl_ted``
     - Lock array (2,607 flop bits), stored normalized sample, mid sample
       and integrator arrays (about 1,000 bits each), the CORDIC (1,530
       flops), the reciprocal normalizer, the lock pipeline, the
       normalizer side pipe and the mu = 1 delay. About 13,800 buffers and
       inverters
   * - ``pzl_cpr``
     - Two sine tables (about 3,600), four derotation products, the active
       copy (1,568 flop bits), the detector products and lock metric (about
       16,000 generic cells in ``pzl_cpr_detect``) and the loop
   * - ``pzl_demap``
     - ``pzl_demap_maxlog`` (35,748) and ``pzl_demap_project`` (11,362),
       the estimator with ``pzl_sqrt`` and ``pzl_recip`` (25,434), the
       averages with their array (16,213), and the LLR and scale products
       with the two active arrays and the token pipeline (27,737 by
       difference)
   * - ``pzl_ctx``
     - ``pzl_ctx_apb`` with about 6,400 shadow flops and the APB read
       multiplexer (31,068), and commit, statistics, ring-ratio unit and
       egress (about 21,900 by difference)

Layout blocks
-------------

Layout runs block by block at 32 carriers, and every layout block must have
at most 40,000 cells. Each synthesized module has a layout plan in
``LAYOUT_PLANS`` of ``syn/check.py``. A module is either laid out whole or
as the listed sub-blocks plus the rest, and a sub-block may have a plan of
its own. Every sub-block is synthesized on its own, and the rest is the
module's cells less those of its sub-blocks. ``syn/check.py`` reads the
sub-blocks' ``result.json``, so they must have run first, and
``syn/summary.py`` repeats the check once every run of ``make synth`` has
finished. The check fails when a layout block is over the limit, when a
sub-block has no result, or when a module has no plan. The flow flattens
each run, so the rest is the difference of two separate syntheses and not a
count of its own cells. For ``pzl_demod`` the difference is below zero,
because the units synthesized alone keep logic that the flattened top
removes, and it says nothing about the top's own cells (the reset
synchronizer and the wiring).

.. list-table::
   :header-rows: 1
   :widths: 24 18 14 44

   * - Layout block
     - Module
     - Cells (32)
     - Source
   * - ``pzl_ingress``
     - ``pzl_ingress``
     - 10,102
     - ``make synth-pzl_ingress``
   * - ``pzl_mf_rail``, twice
     - ``pzl_mf``
     - 34,494
     - ``make synth-pzl_mf_rail``, before this change
   * - rest of ``pzl_mf``
     - ``pzl_mf``
     - 13,177
     - ``make synth-pzl_mf`` less two rails, before this change
   * - ``pzl_interp``
     - ``pzl_interp``
     - 26,480
     - ``make synth-pzl_interp``
   * - ``pzl_ted_lock``
     - ``pzl_ted``
     - 20,757
     - ``make synth-pzl_ted_lock``, before this change
   * - ``pzl_cordic``
     - ``pzl_ted``
     - 19,377
     - ``make synth-pzl_cordic``, before this change
   * - ``pzl_ted_norm_recip``
     - ``pzl_ted``
     - 15,911
     - ``make synth-pzl_ted_norm_recip``, before this change
   * - rest of ``pzl_ted``
     - ``pzl_ted``
     - 30,677
     - ``make synth-pzl_ted`` less its sub-blocks, before this change
   * - ``pzl_cpr_detect``
     - ``pzl_cpr``
     - 16,729
     - ``make synth-pzl_cpr_detect``
   * - rest of ``pzl_cpr``
     - ``pzl_cpr``
     - 35,621
     - ``make synth-pzl_cpr`` less ``pzl_cpr_detect``, before this change
   * - ``pzl_demap_project``
     - ``pzl_demap``
     - 11,362
     - ``make synth-pzl_demap_project``
   * - ``pzl_demap_maxlog``
     - ``pzl_demap``
     - 35,748
     - ``make synth-pzl_demap_maxlog``
   * - ``pzl_demap_est``
     - ``pzl_demap``
     - 25,434
     - ``make synth-pzl_demap_est``
   * - ``pzl_demap_avg``
     - ``pzl_demap``
     - 16,213
     - ``make synth-pzl_demap_avg``
   * - rest of ``pzl_demap``
     - ``pzl_demap``
     - 27,737
     - ``make synth-pzl_demap`` less its sub-blocks
   * - ``pzl_ctx_apb``
     - ``pzl_ctx``
     - 31,068
     - ``make synth-pzl_ctx_apb``, before this change
   * - rest of ``pzl_ctx``
     - ``pzl_ctx``
     - 21,942
     - ``make synth-pzl_ctx`` less ``pzl_ctx_apb``, before this change

``pzl_demap_metric`` holds ``pzl_demap_project`` and ``pzl_demap_maxlog``
and nothing else, so it is not a layout block of its own. The figures
marked "before this change" are the results listed above and were not run
again. Their modules have not changed since, but the sum over a unit was
not checked against a new run of the unit.

Cell breakdown
~~~~~~~~~~~~~~

The breakdown is taken from the netlist of each run (``breakdown`` in
``result.json``). Flops with an asynchronous reset are the control state,
the valid bits and the Es/N0 rows, and array flops are the flop rows inside
``pzl_ram_1r1w``. ABC maps arithmetic and multiplexers of the flattened
netlist into the same gates, so the mapped cells give one combinational
figure, which also holds the buffers and inverters. The operator counts of
the elaborated RTL (``rtl_operators``) show how that figure divides:
multipliers by count, adders and subtractors and multiplexers and shifters
by output bits.

.. list-table::
   :header-rows: 1
   :widths: 20 9 9 9 9 8 11 25

   * - Module
     - Cells
     - Reset flops
     - Array flops
     - Pipeline flops
     - Clock gates
     - Combinational
     - RTL multipliers, adder bits, multiplexer bits
   * - ``pzl_ingress``
     - 10,102
     - 638
     - 512
     - 448
     - 66
     - 8,438
     - 6, 236, 2,815
   * - ``pzl_interp``
     - 26,480
     - 1,297
     - 0
     - 2,153
     - 40
     - 22,985
     - 11, 1,084, 4,126
   * - ``pzl_cpr_detect``
     - 18,281
     - 2,292
     - 0
     - 0
     - 1,131
     - 14,592
     - 18, 187, 475
   * - ``pzl_demap``
     - 116,494
     - 734
     - 6,496
     - 11,240
     - 314
     - 97,710
     - 50, 2,459, 20,266
   * - ``pzl_demap_project``
     - 11,362
     - 3
     - 0
     - 783
     - 3
     - 10,573
     - 11, 323, 34
   * - ``pzl_demap_maxlog``
     - 35,748
     - 7
     - 0
     - 2,498
     - 8
     - 33,235
     - 14, 717, 1,900
   * - ``pzl_demap_est``
     - 25,434
     - 619
     - 1,376
     - 3,231
     - 142
     - 20,066
     - 10, 1,029, 6,835
   * - ``pzl_demap_avg``
     - 16,213
     - 42
     - 2,496
     - 1,308
     - 43
     - 12,324
     - 4, 293, 3,473

Every row was produced by ``make synth-<module>`` (``syn/run.sh <module> 32
2``). The demapper rows are from this version of its RTL. ``pzl_ingress``,
``pzl_interp`` and ``pzl_cpr_detect`` were run again on their unchanged RTL
to obtain the breakdown and gave the same cell counts as in the results
table. The five tiles of ``pzl_interp`` are counted in its cells and in no
column. The other units and sub-blocks were not synthesized again, and their
breakdown is not available, because their runs predate the ``breakdown``
field. Only their cell and flop totals in the results table are known, from
before this change.

Layout
------

``make pnr`` runs the stock flow to the end on each block in ``PNR_BLOCKS``
(``make pnr-<module>`` for one) from ``syn/config.mk`` and
``syn/constraints.sdc``, at ``PNR_CARRIERS`` = 32, with outputs in
``build/pnr``. Every run starts from a clean variant, because the flow does
not notice a changed constraint or setting. ``syn/pnr_corners.tcl`` then
times the final database with its extracted parasitics at the ``WC`` and
``BC`` corners, and ``syn/pnr_check.py`` fails the block unless every step
ran, the router left no DRC violation and no unrouted net, and setup and
hold slack are not negative at either corner. The result is written to
``build/pnr/<module>_n32/result.json``.

Every input has a maximum delay of 470 ps and a minimum delay of 450 ps,
and every output a maximum of 470 ps and a minimum of 0 ps. The minimum
input delay stands for a launch by registers of the parent at the end of the
same clock tree. With the earlier 50 ps, hold repair at the inputs of
``pzl_mf_rail``, whose 936-bit history goes straight into gated-clock
registers, inserted 7,218 buffers at clock tree synthesis and stopped at the
flow's buffer limit with hold still 135 ps short.

Sub-blocks as macros
~~~~~~~~~~~~~~~~~~~~

A unit that is too large for one layout is built with the platform's macro
flow. Each sub-block in its layout plan is laid out on its own as a macro,
and the rest of the unit is then laid out around abstracts of those macros.
``syn/pnr.sh`` reads the role of a module from ``LAYOUT_PLANS`` in
``syn/check.py``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Role
     - Flow settings
   * - Unit laid out whole (``pzl_ingress``, ``pzl_interp``)
     - The platform's power grid with pins on M6, routing up to M7
   * - Sub-block of a unit (``pzl_mf_rail`` and the others in the plans)
     - ``PDN_TCL`` = ``BLOCK_grid_strategy.tcl`` (M4 and M5 ring, pins on
       M5) and ``MAX_ROUTING_LAYER`` = M5, then ``do-generate_abstract``
   * - Rest of a unit (``make pnr-pzl_mf`` and the other units with a plan)
     - The sub-blocks in ``SYNTH_BLACKBOXES`` and ``GDS_ALLOW_EMPTY``, their
       abstracts in ``ADDITIONAL_LEFS``, ``WC_LIB_FILES`` and
       ``BC_LIB_FILES``, ``PDN_TCL`` = ``syn/pnr_pdn.tcl`` and
       ``CORE_MARGIN`` = 2 um for its M5 and M6 core ring

A macro leaves M6 free, so that the parent's M6 straps can land on its M5
power pins. ``syn/pnr_pdn.tcl`` is the platform's grid for a parent of
macros (``BLOCKS_grid_strategy.tcl``) with one change. That grid joins M5
to M6 over every macro, which leaves the M4 power pins of the register file
tiles open, so the tiles of the rest get a grid of their own that joins M4
to M5. A sub-block that contains tiles would need the same change in its
own grid, and none of the present sub-blocks does. The abstract step writes ``<module>.lef`` (every occupied layer
blocked), ``<module>_WC.lib`` and ``<module>_BC.lib`` (timing models of the
routed block with its extracted parasitics) next to the block's final
database in ``build/pnr/results/asap7/pzl_demod/<module>_n32``. The rest of
the unit reads the models in the OpenROAD stages only, the ``WC`` models at
the ``WC`` corner and the ``BC`` models at the ``BC`` corner. The sub-blocks
must therefore be laid out before the rest, and a missing view fails the
run before the flow starts.

Synthesis of the rest takes the black boxes from the RTL and not from the
models, because the elaborated instances carry parameters that a liberty
cell does not have. The netlist reader of OpenROAD rejects a parameter list
on a cell, so ``syn/pnr_blackbox.tcl`` (``SYNTH_CANONICALIZE_TCL``) removes
the parameters from the black-boxed instances.

A passed rest shows that the logic of the rest and its paths to and from
the macro pins meet timing against the macros' models. Paths inside a macro
are checked in the macro's own run.

Layout results
~~~~~~~~~~~~~~

The table lists every layout that passed ``syn/pnr_check.py``. Cells are
those of the flow's own synthesis, and instances include fill and tap
cells.

.. list-table::
   :header-rows: 1
   :widths: 16 7 15 15 10 10 27

   * - Block (32 carriers)
     - DRC
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Cells
     - Instances
     - Make target and note
   * - ``pzl_ingress``
     - 0
     - +1,023 / +21
     - +1,349 / +12
     - 9,299
     - 25,126
     - ``make pnr PNR_BLOCKS=pzl_ingress PNR_CORES=2``, 11,088 s of flow
       on a shared machine
   * - ``pzl_mf_rail``
     - 0
     - +802 / +31
     - +1,417 / +16
     - 34,494
     - 86,261
     - ``make pnr PNR_BLOCKS=pzl_mf_rail``, laid out whole with routing up
       to M7, before the macro flow

Before its stage banks were gated and with a minimum input delay of 50 ps,
``pzl_ingress`` had passed with WC setup +1,051 ps and hold +31 ps, BC
setup +1,273 ps and hold +24 ps and 27,888 instances. No other block has
passed layout. The run of ``pzl_mf_rail`` as a macro was stopped in
detailed routing, because it could not have finished in the time
available, so neither a routed macro of the rail nor a rest of any unit
exists yet. ``pzl_ted_norm_recip``, ``pzl_cordic``, ``pzl_ctx_apb``,
``pzl_demap_project``, ``pzl_demap_avg``, ``pzl_demap_est`` and
``pzl_demap_maxlog`` were not laid out. The macro flow was checked as far
as the floorplan of the rest of ``pzl_mf``, with abstracts of the rail
taken after its clock tree synthesis (``ABSTRACT_SOURCE`` = ``4_cts``).
Synthesis left the two rails as black boxes without parameters (14,899
cells with the 21 tiles and the 2 rails), macro placement put the 23
macros in a die of 269 by 269 um, and the power grid joined the rails at
M5 to M6 and the tiles at M4 to M5. Placement, routing and timing of the
rest were not run.

The minimum input delay of 450 ps remains an assumption for a block laid
out on its own. In the rest of a unit the hold checks at the macro pins
use the macros' models and the real clock tree of the rest, so a passed
rest will check the assumption for the paths into its sub-blocks. No
layout of the assembled top checks it for the units.

``make gl-reset`` runs the synthesized netlist in Icarus from unknown
values with the platform's cell models and the project's tile models. It
holds reset for eight cycles, checks that ``s_axis_tready``, ``pready``,
``pslverr``, ``m_axis_tvalid`` and ``irq`` are known and low during reset
and known after it, and reads ``ID`` with an access that waits from the
first cycle after release.

``make gl-test`` runs top-level tests on the synthesized small build
against the bit-exact model, ``random_qpsk`` and ``random_mixed`` by
default. The netlist comes from ``make synth-pzl_demod
SYN_CARRIERS=8``, and a missing netlist fails the target.
``syn/power/netlist.sh`` turns it into a flat Verilator view in which every
cell is replaced by its liberty function, and ``dv/gl/pzl_gl_tb_top.sv``
connects it to the testbench of ``dv/tb``. The checkers of ``dv/checkers``
and the timing probe are left out because they bind into the RTL
hierarchy, so the test checks the scoreboard against the model and the
register reads of the test. The reset synchronizer is not forced released
as in the RTL testbench, so the flops behind it reset on their clock edges
while ``rst_n`` is low. The target fails on any mismatch or testbench
error, on the testbench watchdog and when the run exceeds
``GL_TEST_TIMEOUT`` (3,600 s) per test. ``GL_TEST_NAMES`` selects other
tests and ``GL_TEST_CARRIERS`` another build.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step of ``make gl-test`` (small build)
     - Wall time on 2 cores
   * - Synthesis (``syn/run.sh pzl_demod 8 2``, 328,751 cells)
     - 2,602 s
   * - Simulation view (``syn/power/netlist.sh``)
     - about 300 s
   * - Verilator build
     - 1,818 s (elaboration 94 s, conversion 396 s, C++ 1,273 s)
   * - ``random_qpsk`` and ``random_mixed``
     - 76 s for both, passed (13,749 and 13,509 beats matched)

The times were measured with the netlist compiled at ``-O1``, on the RTL
from before the active configuration moved into per-carrier arrays, and
``make gl-test`` has not been run on the current RTL. During that run the
model gave other 16-APSK beats at ``-O1`` than at ``-O2``. Valgrind showed
its max-log maxima reading an uninitialized value through an initializer
list, which was replaced by plain arguments, and the model's output on
``random_mixed`` is now the same at both levels and clean under Valgrind.
``syn/gl.mk`` compiles the model and the netlist at ``-O2``, and that build
has not been timed.

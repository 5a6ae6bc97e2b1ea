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

``make synth`` synthesizes the top and the eight units and prints a table
of the results. ``make synth-<module>`` runs one of them, for example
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
     - The eight units only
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
     - 470 ps, 50 ps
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
* A unit has more than 40,000 cells. ``pzl_mf`` is laid out as two
  ``pzl_mf_rail`` blocks and the rest, so the limit applies to the rail and
  to ``pzl_mf`` without its rails.
* The worst setup slack is negative.

Results
-------

The table lists the large build at the slow corner. Slack is the worst setup
slack of any path, register slack that of paths between flops, and depth the
number of cells on the worst path.

.. list-table::
   :header-rows: 1
   :widths: 14 9 8 8 9 7 45

   * - Module
     - Cells
     - Flops
     - Slack (ps)
     - Register slack (ps)
     - Depth
     - Worst path
   * - ``pzl_demod``
     - 561,538
     - 76,768
     - 517
     - 517
     - 39
     - ``u_cpr.u_detect.prev_q_pipe`` to ``u_cpr.u_detect.fd_backward_s12``
   * - ``pzl_ingress``
     - 11,445
     - 1,582
     - 1,245
     - 1,245
     - 24
     - ``ing_gain_s2`` to ``ing_product_q_s3``
   * - ``pzl_mf_rail``
     - 37,906
     - 2,112
     - 550
     - 903
     - 30
     - ``mf_coef_s3`` to ``g_sum1.g_add.right``
   * - ``pzl_mf``
     - 97,175
     - 7,487
     - 852
     - 921
     - 12
     - ``ctx_coef_rd_set`` to ``mf_coef_rd_data``
   * - ``pzl_interp``
     - 84,766
     - 13,304
     - 789
     - 923
     - 15
     - ``mf_slot`` to ``itp_mark_valid``
   * - ``pzl_ted``
     - 94,781
     - 15,106
     - 779
     - 779
     - 33
     - ``u_lock.sp_s7`` to ``u_lock.off_prod_s8``
   * - ``pzl_cpr``
     - 66,433
     - 11,106
     - 741
     - 741
     - 31
     - ``u_loop.freq_next_s14`` to ``u_loop.g_row.phase_row``
   * - ``pzl_demap``
     - 124,740
     - 18,391
     - 586
     - 671
     - 34
     - ``ctx_shadow_cfg`` to ``scale_product_d1``
   * - ``pzl_ctx``
     - 61,575
     - 9,831
     - 628
     - 991
     - 26
     - ``ing_gap_slot`` to ``u_stats.g_counter.gaps_q``

Every RAM above 4,096 bits is built from tiles. In the top these are the two
matched filter histories (11 ``fakeregfile_32x46`` each) and the output FIFO
(4 ``fakeregfile_128x64``). Every ``pzl_clock_gate`` maps to one
``ICGx1_ASAP7_75t_R``. No latch, loop or initial value is found. The only
read-only arrays are the two 1024 x 15 sine tables of ``pzl_cpr`` and a
256 x 17 table in ``pzl_ted``, which become logic.

No path fails before placement. The closest ones are a 32-way select of a
shadow field followed by a multiply in one stage (``pzl_demap``, from
``ctx_shadow_cfg`` to ``scale_product_d1``) and the frequency detector
product of ``pzl_cpr`` (``prev_q_pipe`` to ``fd_backward_s12``, 39 cells),
which will lose part of their margin to wires and skew in layout.

Layout size
-----------

Only ``pzl_ingress`` and ``pzl_mf_rail`` fit a 40,000-cell layout run.
``pzl_mf`` without its rails has 21,363 cells and fits as well. The other
units exceed the limit, and most of their area is per-carrier state kept in
flops together with the 32-way read multiplexers of that state.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Unit
     - Cells
     - Largest state in flops (bits)
   * - ``pzl_interp``
     - 84,766
     - ``queue_value`` 4,096, ``hist_i`` 1,536, ``hist_q`` 1,536, ``active_step`` 1,024
   * - ``pzl_ted``
     - 94,781
     - ``u_lock.u_lock_ram`` 2,528, ``norm_data`` 1,955, ``u_mid_ram`` 1,024, ``u_prev_ram`` 1,024
   * - ``pzl_cpr``
     - 66,433
     - ``u_loop.g_row.freq_row`` 1,024, ``u_loop.g_row.phase_row`` 1,024, ``gain_active`` 832, ``cacq_active`` 672
   * - ``pzl_demap``
     - 124,740
     - ``apsk_active`` 1,536, ``u_est.g_moment_row.m4_row`` 1,216, ``radii_pipe`` 1,152, ``u_est.g_moment_row.m2_row`` 800
   * - ``pzl_ctx``
     - 61,575
     - ``u_apb.g_shadow.apsk_q`` 1,536, ``u_apb.g_shadow.step_q`` 1,024, ``u_apb.g_shadow.cloop_q`` 832, ``u_apb.g_shadow.tloop_q`` 832

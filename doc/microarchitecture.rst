Microarchitecture
=================

The demodulator is one time-shared pipeline. Every cycle holds one input
slot, so the sample path runs at one sample per cycle and never stalls.
Per-carrier state lives in arrays indexed by slot, and a carrier's state is
read when its token reaches a unit and written back before the carrier's next
token can arrive there. Tokens of one carrier are at least ``N`` cycles apart
on the sample path and at least ``2N`` cycles apart on the symbol path. The
only place where data waits is the output FIFO in ``pzl_ctx``.

::

   s_axis -> pzl_ingress -> pzl_mf -> pzl_interp -> pzl_ted -> pzl_cpr -> pzl_demap -> pzl_ctx -> m_axis
                 ^                        ^   |         |
                 +-- mark (target n+K_A) -+   +<- corr -+   (correction with target n+L_T)
   APB <-> pzl_ctx: shadows, commit, statistics, FIFOs, egress; configuration to every unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Module
     - Job
     - Per-carrier state
   * - ``pzl_ingress``
     - Slot counter, gaps, slot errors, resync, AGC, operand isolation,
       sample count, ``first``, ingress apply at ``n + K_A``
     - AGC gain, sample count, started flag, armed target
   * - ``pzl_mf``, ``pzl_mf_rail``
     - 41-tap folded RRC per rail, coefficient table, set select per
       carrier
     - One 960-bit history word per carrier in ``pzl_ram_1r1w``, shared by
       both rails, active set
   * - ``pzl_interp``
     - Timing NCO, correction queue, cubic Farrow, strobe tagging, commit
       mark
     - NCO, 3 past samples per rail, parity, correction queue, active step
       and enable in ``u_active`` (``N`` x 33, read one cycle ahead with
       ``mf_pre_slot``, written at the input stage ``s``)
   * - ``pzl_ted``
     - Detector, normalizers and matching delay, PI filter, timing lock
     - mid sample, previous normalized sample, integrator, lock metric,
       active configuration
   * - ``pzl_cpr``
     - Derotation, phase detector, PLL, frequency detector, carrier lock
     - phase, frequency, acquisition state, lock metric, active row
   * - ``pzl_demap``
     - Decisions, max-log LLRs, M2M4 estimator with ``pzl_sqrt`` and
       ``pzl_recip``
     - M2, M4, symbol count, held scale, Es/N0, active ``MOD`` and
       ``APSK``, active radii
   * - ``pzl_ctx``
     - APB, shadows, commit and pending, direct apply, statistics,
       interrupt, sequence numbers, FIFOs, egress
     - shadows, counters, FIFO pointers, drop flag, drain timer

Shared blocks: ``pzl_ram_1r1w``, ``pzl_clock_gate``, ``pzl_reset_sync``,
``pzl_rr_arbiter``, ``pzl_sqrt``, ``pzl_recip`` and ``pzl_cordic``.

Conventions
-----------

Every module takes ``parameter NUM_CARRIERS`` where it has per-carrier state
and defines ``localparam SLOT_W = $clog2(NUM_CARRIERS)``. Flat per-carrier
vectors place carrier ``c`` at ``[c*W +: W]``. Signals carry the producing
unit's prefix (``ing_``, ``mf_``, ``itp_``, ``ted_``, ``cpr_``, ``dmp_``,
``ctx_``) and, inside a unit, a stage suffix (``_s0``, ``_s1`` ...). All
reset is ``rst_n``, asynchronous, active low, already synchronized at the
top. Datapath values are two's complement unless stated.

A token is a one-cycle ``valid`` with its fields. There is no ready before
the FIFOs. ``first`` marks a carrier's first token of that boundary since it
was enabled, and every unit uses it to start the carrier's state from its
initial value instead of what is stored. ``apply`` marks the symbol (or, on
the sample path, the sample) at which a unit loads its active copy of the
committed fields from the shadows. A unit reads its fields once at its entry
stage and carries them with the token.

Each of ``pzl_mf``, ``pzl_interp``, ``pzl_ted`` and ``pzl_cpr`` also drives
``<prefix>_pre_valid`` and ``<prefix>_pre_slot``, the valid and slot of the
token it will present in the next cycle. The next unit issues its per-carrier
array reads with them, so read data meets the token at its entry stage
without added latency. ``pre_valid`` is high exactly one cycle before
``valid``, and a bound checker asserts both directions and the slot.

Direct apply is a one-cycle vector ``ctx_direct_apply[N-1:0]``, issued only
when no token of a flagged carrier is inside the pipeline. The ingress and
the matched filter load their active fields of each flagged carrier at the
clock edge that ends the cycle. The interpolator, detector, carrier loop and
demapper keep their active fields in a per-carrier array with one write port,
so each of them instead marks the carrier as owing a load in
``pzl_cfg_load``. The owed row is written from the shadows at the unit's load
stage in the first cycle that has no token there and in which the unit's
slot position is the owed carrier, unless that carrier's next token reads
the array in the same cycle. A token whose carrier still owes a load takes
its fields from the shadows and writes the row itself, as a marked token
does. The slot position follows the load stage's tokens and counts on by one
in every empty cycle, so with the slot counter aligned an idle carrier's
position comes round within ``N`` cycles and is always empty. With the
pipeline empty every cycle is empty. ``pzl_ctx`` therefore keeps a direct
commit pending for a load lag of 2N cycles after the direct apply,
which keeps the shadows stable until every owed row is written, and a bound
checker asserts that no unit still owes the carrier when pending clears.

Every unit that loads active fields reports it with ``<unit>_applied_valid``
and ``<unit>_applied_slot`` in the cycle of the load, for a marked token
only. ``pzl_ctx`` tracks the reports per carrier and clears pending when the
set is complete.

Fixed timing
------------

``pzl_ingress`` accepts the sample of cycle ``s`` and presents its token to
``pzl_mf`` in cycle ``s + 4`` (``PZL_ING_LAT``). ``pzl_mf`` presents the
filtered token to ``pzl_interp`` in cycle ``s + 16``. In that cycle the
interpolator reads ``ctx_mark_pending`` for the carrier, which is high from
the cycle after the commit write until the commit clears or is applied
directly. An on-time interpolant whose sample is at the interpolator in a
cycle with it high, and whose carrier has not been marked yet, is marked. In that same cycle ``itp_mark_valid`` sends
``target = scnt + K_A`` to the ingress, which sets ``ing_apply`` on that
carrier's sample token with that count and loads the ingress fields there.
``K_A`` is ``PZL_MARK_LEAD / N + 1`` (3 at ``N = 8``, 1 at ``N = 32``).

The detector returns each correction with ``target = scnt + L_T`` where
``scnt`` is the count of the sample that produced the on-time interpolant.
``L_T`` is 6 at ``N = 8`` and 2 at ``N = 32``, so the path from the
interpolator input to the correction queue write must be at most 47 cycles
(``6 * 8 - 1``). The interpolator keeps up to ``PZL_CORR_QUEUE`` = 4
corrections per carrier and applies each at the NCO update of the sample
whose count equals its target. The carrier loop reads its context word and its active row one cycle ahead
of its token. It writes the context word back 14 cycles after the token,
within ``2N - 2`` at ``N`` = 8, and the active row in the token's own cycle.

The budget is split as follows: at most 12 cycles from ``mf_valid`` to
``itp_valid``, at most 32 cycles from ``itp_valid`` of an on-time
interpolant to ``ted_corr_valid``, and at most 2 cycles from
``ted_corr_valid`` to the queue write. The detector reserves 20 stages for
the normalizer, which a mu = 1 token crosses as a plain delay.

The symbol path latency from the interpolator output to the FIFO write is
fixed per build and stated in :doc:`datapath`. The whole pipeline from
acceptance to FIFO write must stay below ``PZL_DRAIN_CYCLES`` = 192.

Signal levels
-------------

The 16-bit values on ``mf_*``, ``itp_*``, ``ted_*`` and ``cpr_*`` are Q1.15.
For a carrier at the AGC reference level whose coefficient set matches its
roll-off and rate, the on-time symbol of a unit-energy constellation has a
magnitude of about ``A_NOM`` = 8192 (0.25 of full scale). The headroom above
it covers inter-symbol peaks and noise at low Es/N0. Loop gains and default
register values are scaled for this level, and the demapper estimates the
actual amplitude.

Unit ports
----------

The flat vector widths use ``N = NUM_CARRIERS`` and ``S = SLOT_W``.

``pzl_ingress``
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``s_axis_tvalid``, ``s_axis_tdata[23:0]``, ``s_axis_tuser[S-1:0]``
     - in
     - Input stream
   * - ``ing_tready``
     - out
     - Registered, high from the first cycle after reset
   * - ``ctx_shadow_cfg[32N-1:0]``, ``ctx_direct_apply[N-1:0]``
     - in
     - Configuration
   * - ``ctx_agc[31:0]``, ``ctx_resync``, ``ctx_align_hold``
     - in
     - AGC register, one-cycle resync request, alignment hold
   * - ``itp_mark_valid``, ``itp_mark_slot[S-1:0]``, ``itp_mark_target[7:0]``
     - in
     - Ingress apply target
   * - ``ing_valid``, ``ing_slot[S-1:0]``, ``ing_first``, ``ing_apply``,
       ``ing_scnt[7:0]``, ``ing_i[11:0]``, ``ing_q[11:0]``
     - out
     - Sample token
   * - ``ing_gap_valid``, ``ing_gap_slot[S-1:0]``, ``ing_slot_error``
     - out
     - Gap and slot error events
   * - ``ing_aligned``, ``ing_resync_busy``, ``ing_idle``
     - out
     - Status. ``ing_idle`` is high in the ``N - 1`` stopped cycles that
       follow a ``ctx_resync`` cycle, and in every unaligned cycle without an
       accepted sample. It is low in a ``ctx_resync`` cycle that finds the
       counter aligned
   * - ``ing_applied_valid``, ``ing_applied_slot[S-1:0]``
     - out
     - Marked apply done
   * - ``ing_active_enable[N-1:0]``, ``ing_agc_gain[16N-1:0]``
     - out
     - Readback

``pzl_mf``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``ing_*`` sample token
     - in
     - As above
   * - ``ctx_shadow_cfg[32N-1:0]``, ``ctx_direct_apply[N-1:0]``
     - in
     - Configuration
   * - ``ctx_coef_wr_valid``, ``ctx_coef_wr_set[2:0]``,
       ``ctx_coef_wr_index[4:0]``, ``ctx_coef_wr_data[15:0]``
     - in
     - Coefficient write, already checked by ``pzl_ctx``
   * - ``ctx_coef_rd_set[2:0]``, ``ctx_coef_rd_index[4:0]``,
       ``mf_coef_rd_data[15:0]``
     - in, out
     - Combinational coefficient read
   * - ``mf_valid``, ``mf_slot[S-1:0]``, ``mf_first``, ``mf_scnt[7:0]``,
       ``mf_i[15:0]``, ``mf_q[15:0]``
     - out
     - Filtered sample token
   * - ``mf_applied_valid``, ``mf_applied_slot[S-1:0]``,
       ``mf_active_set[3N-1:0]``
     - out
     - Apply report and active set per carrier

``pzl_interp``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``mf_*`` token
     - in
     - As above
   * - ``ctx_shadow_cfg[32N-1:0]``, ``ctx_shadow_step[32N-1:0]``,
       ``ctx_mark_pending[N-1:0]``, ``ctx_direct_apply[N-1:0]``
     - in
     - Configuration
   * - ``ted_corr_valid``, ``ted_corr_slot[S-1:0]``,
       ``ted_corr_value[31:0]``, ``ted_corr_target[7:0]``
     - in
     - Signed correction in Q2.30 step units with its target count
   * - ``itp_valid``, ``itp_slot[S-1:0]``, ``itp_first``, ``itp_apply``,
       ``itp_ontime``, ``itp_scnt[7:0]``, ``itp_i[15:0]``, ``itp_q[15:0]``
     - out
     - Strobe token
   * - ``itp_mark_valid``, ``itp_mark_slot[S-1:0]``,
       ``itp_mark_target[7:0]``
     - out
     - To the ingress
   * - ``itp_applied_valid``, ``itp_applied_slot[S-1:0]``
     - out
     - Apply report

``pzl_ted``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``itp_*`` strobe token
     - in
     - As above
   * - ``ctx_shadow_cfg``, ``ctx_shadow_tloop[32N-1:0]``,
       ``ctx_shadow_tpull[24N-1:0]``, ``ctx_shadow_step[32N-1:0]``,
       ``ctx_direct_apply``
     - in
     - Configuration
   * - ``ctx_tlock[31:0]``, ``ctx_rho_min[31:0]``
     - in
     - Global registers
   * - ``ted_corr_*``
     - out
     - Correction to the interpolator
   * - ``ted_valid``, ``ted_slot[S-1:0]``, ``ted_first``, ``ted_apply``,
       ``ted_i[15:0]``, ``ted_q[15:0]``, ``ted_tlock``
     - out
     - Symbol token, the on-time interpolant unchanged
   * - ``ted_applied_valid``, ``ted_applied_slot[S-1:0]``,
       ``ted_lock[N-1:0]``
     - out
     - Apply report, lock readback

``pzl_cpr``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``ted_*`` symbol token
     - in
     - As above
   * - ``ctx_shadow_cfg``, ``ctx_shadow_cloop[32N-1:0]``,
       ``ctx_shadow_cacq[32N-1:0]``, ``ctx_shadow_apsk[48N-1:0]``,
       ``ctx_direct_apply``, ``ctx_clock[31:0]``
     - in
     - Configuration
   * - ``cpr_valid``, ``cpr_slot[S-1:0]``, ``cpr_first``, ``cpr_apply``,
       ``cpr_i[15:0]``, ``cpr_q[15:0]``, ``cpr_tlock``, ``cpr_clock``
     - out
     - Derotated symbol token
   * - ``cpr_applied_valid``, ``cpr_applied_slot[S-1:0]``,
       ``cpr_lock[N-1:0]``, ``cpr_acquiring[N-1:0]``, ``cpr_freq[32N-1:0]``
     - out
     - Apply report and readback

``pzl_demap``
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Description
   * - ``cpr_*`` symbol token
     - in
     - As above
   * - ``ctx_shadow_cfg``, ``ctx_shadow_apsk[48N-1:0]``,
       ``ctx_direct_apply``, ``ctx_llr_scale[31:0]``, ``ctx_est[31:0]``
     - in
     - Configuration. ``ctx_shadow_apsk`` holds the derived 16-APSK constants
       per carrier, format in :doc:`datapath`
   * - ``dmp_valid``, ``dmp_slot[S-1:0]``, ``dmp_apply``,
       ``dmp_llr[23:0]``, ``dmp_hard[3:0]``, ``dmp_mod[1:0]``,
       ``dmp_tlock``, ``dmp_clock``
     - out
     - Demapped symbol, LLRs packed as in the output beat
   * - ``dmp_applied_valid``, ``dmp_applied_slot[S-1:0]``,
       ``dmp_esn0[16N-1:0]``
     - out
     - Apply report and readback

``pzl_ctx``
~~~~~~~~~~~

``pzl_ctx`` has the APB and ``m_axis`` ports and ``irq``, takes every
``*_applied_*``, status and readback output above, the ingress events and
``dmp_*``, and drives every ``ctx_*`` signal above plus
``ctx_shadow_ring[11N-1:0]``. ``ctx_resync`` is high for one cycle, the cycle
after a write of 1 to ``CTRL.RESYNC`` completes.

Shared blocks
-------------

``pzl_ram_1r1w #(WIDTH, DEPTH)`` has ``clk``, ``rd_en``,
``rd_addr[$clog2(DEPTH)-1:0]``, ``rd_data[WIDTH-1:0]``, ``wr_en``,
``wr_addr``, ``wr_data``. Read data appears in the cycle after ``rd_en`` and
holds until the next read. A read and a write of the same address in one
cycle is not allowed and is asserted against. There is no reset. Arrays of
more than 4,096 bits use the macro view, built from ``fakeregfile_32x46``,
``fakeregfile_64x64`` or ``fakeregfile_128x64`` tiles whose ``rclk`` and
``wclk`` are gated by ``rd_en`` and ``wr_en`` through ``pzl_clock_gate``.
Smaller arrays use flop rows.

``pzl_clock_gate`` has ``clk``, ``enable``, ``test_enable`` and
``gated_clk``, a latch-based gate in simulation that maps to
``ICGx1_ASAP7_75t_R`` in synthesis. ``pzl_reset_sync`` has ``clk``,
``rst_n_in`` and ``rst_n_out``, two flops, asynchronous assert and
synchronous release. ``pzl_rr_arbiter #(WIDTH)`` grants one requester per
cycle in round-robin order after the last grant.

Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second reading of
the plan against the requirements added cases R2-1 to R2-4. Every case below
was fixed in the architecture before the RTL was written, unless the fix
column says otherwise. The last column names the test or run that covers the
case, and says so where that test does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Small build at 2.2 samples per symbol with mu = 0. On-time tokens of a
       carrier reach the detector 16 cycles apart, less than the normalizer
       depth, so a symbol reads a stale normalized sample or a mid sample
       already overwritten by the next one.
     - High
     - The mid sample is latched when the on-time token enters the detector
       and travels with it. The previous normalized sample is read and
       written in one stage at the normalizer output, with a spacing
       assertion there.
     - ``tgt-timing-mu-mix`` (small build, 2.2 samples per symbol, every mu
       interleaved, bit-exact against the model), ``tgt-timing-scurve``
       (zero crossing for mu = 0), ``unit-ted``, and the spacing assertions
       in ``pzl_ted_checker``.
   * - DR-2
     - The cubic evaluated at ``n + 0.5`` over samples ``n-3 .. n``
       extrapolates and loses about 3 dB at 0.2 cycles per sample.
     - High
     - The interpolant is placed at ``(n - 2) + mu`` inside the middle
       interval, with the fixed two-sample delay stated.
     - ``unit-interp`` against an independent cubic Lagrange reference over
       mu in [0, 1), the ``tgt-timing-jitter-*`` tests and the 8-PSK loss
       measurement ``tgt-carrier-loss``.
   * - DR-3
     - A carrier switched from QPSK, mu = 0 to 16-APSK, mu = 1 with new gains.
       The symbol still inside the detector picks up the new mu and gains.
     - High
     - Each unit reads its fields once at entry and carries them with the
       token.
     - ``tb-reconfig`` (step and gains), ``tgt-timing-mu-change`` (mu, with
       the neighbours compared against a run without the change) and
       ``tgt-switch`` (QPSK, mu = 0 to 16-APSK, mu = 1), each against the
       bit-exact model.
   * - DR-4
     - At two slots the read-modify-write windows are 2 and 3 cycles, far
       shorter than the loops, so a two-slot formal build would be a
       different design.
     - Medium
     - Elaboration rejects fewer than 8 slots. Formal runs the 8-slot build
       with two carriers enabled.
     - ``make lint`` checks that 4 and 12 slots are rejected by Verilator
       and slang. Formal is not built yet.
   * - DR-5
     - After enable, M2 and M4 fill from zero with a fixed leak, and the
       radicand is negative for about 1,100 symbols, so every LLR is zero.
     - High
     - Gear-shifted weight ``2^-min(ceil(log2 k), s)`` and a restart at
       enable and at a modulation or ring-ratio change.
     - Every top-level test compares from the first symbol after enable
       against the bit-exact model. ``tgt-estimator`` reads ESN0 before the
       64th symbol.
   * - DR-6
     - QPSK statistics left in the averages after a switch to 16-APSK give a
       negative noise estimate and flipped LLR signs. All-zero input gives a
       zero noise estimate. Noise only gives a negative radicand.
     - High
     - Radicand clamped at zero, noise floored at ``M2 2^-FLOOR``, previous
       scale held below an M2 floor, restart on a modulation change.
     - ``tb-all_zero``, ``tgt-estimator`` (all-zero and noise-only
       carriers) and ``tgt-switch`` (switch at 10 dB with LLR sign checks),
       against the model.
   * - DR-7
     - A commit to a disabled carrier that leaves it disabled has no token to
       apply it, so pending never clears.
     - High
     - Any commit to an idle carrier is a direct apply, two cycles after the
       write. Pending clears within a stated bound, asserted.
     - ``tb-commit_disabled``, ``tb-disable_reenable``, and the pending
       bound assertions in ``pzl_ctx_checker``.
   * - DR-8
     - A carrier without signal drives the timing integrator to the step
       clamp, 9% off rate, and cannot reacquire.
     - High
     - The integrator saturates at a programmed pull range around the
       nominal step (``TPULL``, 2,000 ppm by default).
     - ``unit-ted`` integrator saturation and the measurement
       ``tgt-carrier-onset`` (20,000 noise symbols, then signal).
   * - DR-9
     - A resync delays a carrier's samples by more than ``N`` cycles, so a
       correction written at a fixed cycle lands on the wrong sample.
     - Medium
     - Corrections carry their target sample count and wait for it. The
       estimator scale travels with its symbol.
     - ``tb-resync`` and ``tb-resync_idle`` against the model, ``unit-interp``
       with long gaps between a carrier's tokens, and the ``L_T`` assertion
       in ``pzl_interp_checker``.
   * - DR-10
     - fakeregfile tiles draw about 1.3 pJ per clock edge whatever their
       enables, which puts the 4-of-32 power ratio near 84%.
     - High
     - ``pzl_ram_1r1w`` gates each tile's read and write clocks with their
       enables.
     - ``unit-ram`` covers the gated tiles. The power measurement
       (``make power``) has not completed a run yet.
   * - DR-11
     - Under mu = -1 at 5 dB the float reference moves about 2 dB with the
       magnitude clamp, against a 1 dB tolerance.
     - High
     - ``RHO_MIN`` is a register applied identically in the RTL, the
       bit-exact model and the float model.
     - ``unit-cordic`` (clamp against an exact reference), ``unit-ted``, and
       ``tgt-timing-jitter-m1_5db``, whose floating-point model applies the
       same clamp.
   * - DR-12
     - The matched filter alone is about 43,000 cells, over the layout limit.
     - Medium
     - Each rail is a ``pzl_mf_rail`` instance and a layout unit.
     - ``make synth`` reports the cells of ``pzl_mf_rail`` on its own:
       37,906 at 32 carriers. At 8 carriers the history falls to the flop
       view and the rail grows to 60,322 cells, which is still open.
   * - R2-1
     - A pull-range limit on the whole loop correction clips the proportional
       path on most symbols at BLT = 1e-3 and 5 dB, so the loop bandwidth no
       longer matches theory.
     - High
     - The pull range limits the integrator only. The sum is limited by the
       clamp of the step to [1, 4).
     - ``unit-ted`` compares the correction bit-exactly with a reference
       whose proportional path is unlimited, and the floating-point jitter
       model has no pull-range limit (``tgt-timing-jitter-*``).
   * - R2-2
     - A restart of the M2M4 averages after a modulation change yields a
       wrong amplitude and a floored noise for the first symbols, so LLRs
       saturate with the wrong confidence.
     - High
     - The carrier keeps its previous scale, or a default after enable,
       until the new averages cover 64 symbols.
     - ``unit-demap`` hold rules, ``tgt-switch`` (no LLR sign flip after the
       switch) and ``tgt-estimator``.
   * - R2-3
     - In the small build, three corrections are in flight during a resync
       and a single held register keeps only the last one.
     - High
     - Per-carrier queue of four corrections with their target counts.
     - ``tb-resync_idle`` (source idle for 300 cycles after a resync, small
       build, against the model) and ``unit-interp`` with long gaps.
   * - R2-4
     - After reset the slot counter is unaligned, so a commit issued before
       the source starts never applies and pending never clears.
     - High
     - While the pipeline is empty, every pending commit applies directly,
       and the slot counter does not align during the apply.
     - ``tb-commit_disabled`` commits and polls pending before the source
       starts. ``tb-resync_idle`` commits to a running carrier during a
       resync with the source idle and requires pending to clear within
       ``DRAIN`` + 64 cycles.

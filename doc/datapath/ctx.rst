pzl_ctx
-------

``pzl_ctx`` holds the APB register file, the shadow registers, commit and
pending, the statistics and interrupt, the output FIFOs with their egress,
and the ring-ratio unit that derives the 16-APSK constants from ``RING``.
Apart from the ring-ratio unit it has no datapath arithmetic, so mostly its
cycle timing is given here. Cycle ``t`` is always the cycle in which an APB
access completes, and a register written in ``t`` reads the new value from
``t + 1``.

The block is split into ``pzl_ctx_apb`` (decode, registers, read mux),
``pzl_ctx_commit`` (pending, direct apply, drain timers), ``pzl_ctx_stats``
(counters and interrupt), ``pzl_ctx_egress`` (sequence numbers, FIFOs,
output) and ``pzl_ctx_ring`` (ring-ratio unit).

The shadows of every carrier are flop rows in ``pzl_ctx_apb``, because every
unit reads them at its apply point and APB reads them back. Each field of
each carrier (``CFG``, ``STEP``, ``TLOOP``, ``TPULL``, ``CLOOP``, ``CACQ``,
and ``RING`` with its derived ``ctx_shadow_apsk`` word) has its own clock
gate, opened by a write to that field and while ``rst_n`` is low, so no bit
needs a hold multiplexer. The statistics counters stay in flops in
``pzl_ctx_stats`` because APB reads them back.

The large build of ``pzl_ctx`` is above the 40,000-cell layout limit, so it
is laid out as two blocks: ``pzl_ctx_apb`` with the shadows and the read
multiplexer, and the rest of ``pzl_ctx`` (commit, statistics, egress and
ring-ratio unit).

APB
~~~

``pready`` is low while the internal reset is asserted and during the stall
of an accepted ``RING`` write (`Ring-ratio unit`_), and high otherwise.
``prdata`` and ``pslverr`` are decoded combinationally in the completing cycle from the
address and the register state of that cycle, so a read in cycle ``t``
returns the value held during ``t``. ``paddr[1:0]`` and ``pprot`` are not
decoded. On ``PSLVERR`` the read data is zero and nothing changes.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Address
     - Read
     - Write
   * - ``0x000`` to ``0x034``
     - Register value, reserved bits zero
     - As in the access column of :doc:`interface`
   * - ``0x038`` to ``0x0FF``
     - ``PSLVERR``
     - ``PSLVERR``
   * - Carrier block ``c < N``, offsets ``0x00`` to ``0x18`` and ``0x20`` to
       ``0x34``
     - Register value
     - Shadow write, counter clear or ``PSLVERR``
   * - Carrier block ``c < N``, offsets ``0x1C``, ``0x38``, ``0x3C``
     - ``PSLVERR``
     - ``PSLVERR``
   * - Carrier block ``c >= N`` (up to ``0xFFF``)
     - ``PSLVERR``
     - ``PSLVERR``
   * - ``0x1000 + 0x80 s + 4 k``, ``k <= 20``
     - Coefficient, sign-extended
     - Coefficient write or ``PSLVERR``
   * - Coefficient word ``k >= 21``, and ``0x1400`` and above
     - ``PSLVERR``
     - ``PSLVERR``

A write is refused with ``PSLVERR`` when the address is unmapped, when
``pstrb`` is not ``4'b1111``, when the register is read-only and not a
counter (``ID``, ``BUILD``, ``STATUS``, ``CSTATUS``, ``ESN0``, ``FREQ``,
``AGC_GAIN``), when it is a shadow register of a carrier whose ``COMMIT`` bit
reads 1 in cycle ``t``, and when it is a coefficient of a set in use in cycle
``t``. Reads never check ``pstrb``. ``CTRL`` reads zero without error.

Written values are masked to their fields. ``LLR_SCALE`` and ``RHO_MIN`` keep
bits ``[15:0]``.

A coefficient write drives ``ctx_coef_wr_*`` in cycle ``t`` itself, so the
matched filter table holds the new word from ``t + 1``. The set is in use
when some carrier ``c`` selects it in its shadow ``CFG.SET`` or in
``mf_active_set`` and is enabled in its shadow ``CFG``, enabled in
``ing_active_enable`` or not idle in the sense of `Idle and empty`_.
Coefficient reads drive ``ctx_coef_rd_set`` and ``ctx_coef_rd_index`` from
the address and return ``mf_coef_rd_data`` in the same cycle.

Status readback
~~~~~~~~~~~~~~~

Status registers are read directly from the unit outputs in cycle ``t``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Source
   * - ``STATUS``
     - ``[0]`` ``ing_aligned``, ``[1]`` ``ing_resync_busy`` or ``ctx_resync``
   * - ``CSTATUS``
     - ``[0]`` ``ted_lock[c]``, ``[1]`` ``cpr_lock[c]``, ``[2]``
       ``ing_active_enable[c]``, ``[3]`` ``cpr_acquiring[c]``
   * - ``ESN0``
     - ``dmp_esn0[16c +: 16]``
   * - ``FREQ``
     - ``cpr_freq[32c +: 32]``
   * - ``AGC_GAIN``
     - ``ing_agc_gain[16c +: 16]``, zero-extended

``ctx_resync`` is high in cycle ``t + 1`` after a write with ``CTRL[0]`` set.
``STATUS.RESYNC`` includes it, so the bit reads 1 from ``t + 1`` even if the
ingress raises ``ing_resync_busy`` a cycle later.

Pending
~~~~~~~

A write of 1 to ``COMMIT[c]`` in cycle ``t`` sets pending from ``t + 1`` when
the bit reads 0 in ``t``. A bit that reads 1 in ``t`` is left alone, even if
the old commit clears in that same cycle. ``ctx_pending`` is the register
that ``COMMIT`` reads. Each pending carrier has a report set that is emptied
when pending is set. Every report below adds its unit to the set of carrier
``*_applied_slot`` (or of the FIFO write) in the cycle it is seen, and reports
for a carrier that is not pending are ignored.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Report
     - Source
   * - ingress
     - ``ing_applied_valid``
   * - matched filter
     - ``mf_applied_valid``
   * - interpolator
     - ``itp_applied_valid``
   * - detector
     - ``ted_applied_valid``
   * - carrier loop
     - ``cpr_applied_valid``
   * - demapper
     - ``dmp_applied_valid``
   * - FIFO
     - FIFO write of the ``dmp_apply`` symbol, stored or dropped

Pending clears at the end of cycle ``x``, and ``COMMIT`` reads 0 from
``x + 1``, in the first cycle ``x`` that meets one of these conditions:

* the shadow ``CFG.ENABLE`` is 1, the carrier is not in a load window, and
  the report set is complete with the reports of cycle ``x``,
* ``x = u + 2N``, where ``u`` is the cycle of the carrier's direct apply.

A disable (shadow ``CFG.ENABLE`` = 0) never clears on its reports. It clears
at the end of the load window of the direct apply that follows once the
carrier is idle.

The load window of a direct apply in cycle ``u`` covers cycles ``u + 1`` to
``u + 2N``. The interpolator, detector, carrier loop and demapper write the
owed row of their active-configuration array from the shadows inside this
window, so pending stays high and every shadow write to the carrier is
refused until it ends.

``ctx_mark_pending[c]`` is ``ctx_pending[c]`` with the cycle of the direct
apply and its load window removed. The interpolator marks on it, so no token
is marked for a commit that has already been applied directly.

Idle and empty
~~~~~~~~~~~~~~

Each carrier has an enabled flag and an 8-bit drain timer. Reset leaves every
carrier disabled with an expired timer, that is idle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event in cycle ``x``
     - Effect
   * - ``ctx_direct_apply[c]``, shadow ``CFG.ENABLE`` = 1
     - Enabled from ``x + 1``
   * - ``ctx_direct_apply[c]``, shadow ``CFG.ENABLE`` = 0
     - Disabled and idle from ``x + 1``
   * - ``ing_applied_valid`` for pending carrier ``c``, shadow
       ``CFG.ENABLE`` = 0
     - Disabled from ``x + 1``, idle from ``x - 2 + DRAIN``

The ingress raises ``ing_applied_valid`` two cycles after it accepts the
sample that applies the disable (``PZL_CTX_ING_REPORT_LAT``), so the carrier
is idle exactly ``DRAIN`` cycles after that acceptance.

The pipeline is empty in cycle ``x`` when ``ing_idle`` was high in each of
the ``DRAIN`` cycles ``x - DRAIN`` to ``x - 1``. Cycles in reset do not
count. This relies on ``ing_idle`` being low in every cycle in which a sample
is accepted, including the cycle of the sample that aligns the counter.

Direct apply
~~~~~~~~~~~~

``ctx_direct_apply`` is a register. Bit ``c`` is high in cycle ``u`` when
carrier ``c`` was pending in ``u - 1``, did not clear in ``u - 1``, was
neither applied directly nor in a load window in ``u - 1``, and in cycle
``u`` is idle or the pipeline is empty. Since pending rises in ``t + 1`` the
earliest direct apply is ``u = t + 2``, and every pending carrier applies in
its first qualifying cycle, once per commit. Carriers that qualify in the
same cycle apply together.

``ctx_align_hold`` is high in cycles ``u``, ``u + 1`` and ``u + 2`` after
every cycle ``u`` with any bit of ``ctx_direct_apply`` set, and a further
direct apply inside that window extends it to its own ``u + 2``.

Every unit must drop an armed marked apply of a carrier at a direct apply of
that carrier. Otherwise an ingress target armed before a long stop would
apply at a later sample and report against the next commit.

Commit bounds
~~~~~~~~~~~~~

The bounds below give the last cycle in which ``COMMIT[c]`` may read 1 for a
commit written in cycle ``t``. The marked bounds assume no resync. The
interpolator clamps its period ``W`` = ``STEP + CORR`` below 4.0, so every
eight consecutive samples of a carrier contain an on-time interpolant. ``L``
is the cycle count from acceptance to the FIFO write, which is below
``DRAIN``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Carrier state in ``t + 1``
     - Last cycle pending
     - ``N`` = 8
     - ``N`` = 32
   * - Idle
     - ``t + 2 + 2N``
     - ``t + 18``
     - ``t + 66``
   * - Disabled, draining
     - ``t + 2 + DRAIN + 2N``
     - ``t + 210``
     - ``t + 258``
   * - Enabled, commit keeps it enabled
     - ``t - 16 + 8N + DRAIN``
     - ``t + 240``
     - ``t + 432``
   * - Enabled, commit disables it
     - ``t - 16 + (10 + K_A) N + DRAIN``
     - ``t + 280``
     - ``t + 528``

For the marked rows, the marked sample ``n`` is accepted at most
``N - 1 + 7N`` cycles after ``t + 1 - MARK_LEAD``. Its symbol reaches the FIFO
write ``L`` cycles later, and the ingress and matched filter report at sample
``n + K_A`` within ``K_A N + MARK_LEAD`` cycles of sample ``n``, which is
also below ``DRAIN``. A disable then waits ``DRAIN`` cycles after the
acceptance of sample ``n + K_A`` for its direct apply, and ``2N`` cycles more
for the load window.

A resync stops the flow of samples. Every cycle with ``ing_idle`` high from
cycle ``t + 1 - MARK_LEAD`` on extends the marked bounds by one cycle, and
every return to alignment by a further ``N`` cycles, because the counter may
adopt a new slot phase. Once ``ing_idle`` has been high for ``DRAIN`` cycles
the pipeline is empty, and the commit clears by direct apply, ``2N`` cycles
after it. The checker counts the bounds in this form and adds the load window
to the marked rows as well.

Statistics and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

``GAPS[c]`` counts ``ing_gap_valid`` with ``ing_gap_slot`` = ``c``,
``SLOT_ERRORS`` counts ``ing_slot_error`` and ``DROPS[c]`` counts drops at the
FIFO write. An event in cycle ``x`` reads from ``x + 1``. A write to a counter
in ``t`` clears it at the end of ``t``, or sets it to 1 when an event falls in
``t``. The counters saturate at 65535.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``IRQ_STATUS`` bit
     - Set by an event in cycle ``x``, reads 1 from ``x + 1``
   * - ``SLOT_ERROR``
     - ``ing_slot_error``
   * - ``DROP``
     - A drop at the FIFO write
   * - ``GAP``
     - ``ing_gap_valid``
   * - ``TLOCK_LOSS``
     - ``ted_lock[c]`` is 0 in ``x`` and was 1 in ``x - 1``, with
       ``ing_active_enable[c]`` high in ``x``
   * - ``CLOCK_LOSS``
     - The same for ``cpr_lock[c]``

A write of 1 to a bit in ``t`` clears it at the end of ``t`` unless an event
of that bit falls in ``t``. ``irq`` is a register loaded from the next values
of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so in every cycle it equals the OR of
``IRQ_STATUS & IRQ_ENABLE`` as read in that cycle.

Sequence numbers and FIFOs
~~~~~~~~~~~~~~~~~~~~~~~~~~

A demapped symbol with ``dmp_valid`` in cycle ``d`` is registered and written
in cycle ``w = d + 1``. In ``w`` it takes carrier ``c``'s sequence counter,
which then increments, whether the symbol is stored or dropped. The symbol is
dropped when carrier ``c``'s FIFO holds 16 entries at the start of ``w``,
even if a read frees an entry in that same cycle. This keeps the write and the
read of one address apart.

A stored symbol is written as the beat bits ``[48:0]``: ``dmp_llr``,
``dmp_hard``, ``dmp_mod``, ``dmp_tlock`` and ``dmp_clock`` in ``[31:0]``, the
sequence number in ``[47:32]`` and the carrier's drop flag in ``[48]``. The
drop flag is set by every drop and cleared by the next stored symbol, which
carries it. Reset clears the sequence counters, drop flags and FIFO pointers
and nothing else, so a disable and enable keep them.

The 16 entries of carrier ``c`` are words ``16 c`` to ``16 c + 15`` of one
``pzl_ram_1r1w`` of ``16 N`` words by 49 bits, addressed by the carrier's
write and read pointers.

The FIFO depth and the width of the sequence counter are the parameters
``FIFO_DEPTH`` and ``SEQ_WIDTH`` of ``pzl_ctx_egress``. ``pzl_ctx`` leaves
both at their defaults, which are the product values above (16 and 16), and
the formal proof of the egress sets them lower (see :doc:`verification`).
``FIFO_DEPTH`` must be a power of two, because the pointers wrap by
truncation. The counts, pointers, write word and FIFO word take their widths
from the two parameters. A sequence number narrower than 16 bits is stored
narrower and zero-extended into ``SEQ`` of the beat, so the beat format does
not change.

The sequence number, the write pointer and the drop flag of a carrier are
written only by its symbols, so they form one 21-bit write word per carrier
in a second ``pzl_ram_1r1w`` (``u_write_word``, drop flag in bit 20, sequence
number in ``[19:4]``, write pointer in ``[3:0]``). The word is read in the
cycle ``d`` of ``dmp_valid`` with ``dmp_slot``, used in ``d + 1`` and written
back at the end of ``d + 1`` for every symbol, stored or dropped. A carrier's
symbols are at least ``2 N`` cycles apart, so no bypass is needed. A flop per
carrier, cleared by reset and set by the first write, marks the word valid.
While it is clear the word reads as zero, which is the reset state above.
The count and the read pointer stay in flops, because the arbiter reads
every count in parallel and the read pointer is read in the cycle of the
grant.

Egress
~~~~~~

Every cycle, a ``pzl_rr_arbiter`` picks one carrier with a non-zero count and
one RAM read is issued for it if the output stage has room. The count and
read pointer change at the issue, so a read in flight is never counted as
data. The RAM data arrives in the next cycle and enters a three-entry output
queue whose head is the ``m_axis`` register, with ``CARRIER`` added at
``[60:56]`` and the reserved bits zero. A read is issued only while the
queue entries plus the read in flight are at most two. This sustains one beat
per cycle while ``m_axis_tready`` is high, without a combinational path from
``m_axis_tready`` to the RAM.

Under backpressure up to three symbols wait in the output queue besides the
16 FIFO entries. A carrier that is alone in the output therefore holds 19
symbols before its first drop. A symbol with ``dmp_valid`` in ``d`` can be on
``m_axis`` from ``d + 4`` at the earliest. ``m_axis_tdata`` changes only when the head is popped or loaded
into an empty queue.

Ring-ratio unit
~~~~~~~~~~~~~~~

Each carrier's ``ctx_shadow_apsk`` word holds the constants that
the demapper section defines for the ring ratio ``gamma`` in ``RING``. They are
derived by one sequential unit shared by all carriers, which runs while an
accepted ``RING`` write is stalled. The word is loaded together with
``RING`` at the end of the completing cycle ``t``, so both read the new value
from ``t + 1``. Reset loads every word with the constants of the ``RING``
reset value.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Value, unsigned Q2.14
   * - ``[15:0]``
     - ``R1``
     - ``2 / sqrt(1 + 3 gamma^2)``
   * - ``[31:16]``
     - ``R2``
     - ``gamma R1``
   * - ``[47:32]``
     - ``1 / (2 - k_a)``
     - Saturated at 0xFFFF

The format leaves open what happens when ``1 / (2 - k_a)`` does not fit. With
``D = 1 + 3 gamma^2`` the constants satisfy ``k_a = 4 (1 + 3 gamma^4) / D^2``,
which is 1 at ``gamma`` = 1, tends to 4/3 for large ``gamma`` and exceeds 1.75
below ``gamma`` of about 0.447, reaching 4 at ``gamma`` = 0. The field is
therefore set to 0xFFFF whenever ``1 / (2 - k_a)`` is 4.0 or more, or
``k_a`` is 2 or more. This happens for ``RING`` values 0x000 to 0x072 only.
At ``gamma`` = 0, ``R1`` is exactly 2.0 (0x8000) and ``R2`` is 0.

Stall timing
^^^^^^^^^^^^

A ``RING`` write is accepted when it would complete without ``PSLVERR``.
If its first access-phase cycle is ``a``, ``pready`` is low in cycles ``a``
to ``a + 23`` and the write completes in ``t = a + 24``. The unit counts
steps 0 to 24 in these cycles, step ``k`` in cycle ``a + k``. A write that
waits in its access phase during reset starts at step 0 in the first cycle
after reset.

A refused ``RING`` write (partial ``pstrb`` or a pending carrier) completes
with ``PSLVERR`` in its first access cycle, with neither stall nor effect.
The refusal is decided in cycle ``a``. Pending cannot be set during a stall,
because no ``COMMIT`` write can complete, so an accepted write is still
accepted in ``t``. Every other access completes in its first access cycle.

Algorithm
^^^^^^^^^

The unit works on the integer ``g = RING[10:0]``, so ``gamma = g / 256``.
Division is by truncation, ``isqrt(v)`` is ``floor(sqrt(v))``, and
``bitlen(v)`` is the number of bits of ``v`` without leading zeros. The radii
come from one square root and two divisions by it:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Definition
   * - ``E``, 24 bits
     - ``2^16 + 3 g^2``, which is ``2^16 D``
   * - ``s``, 22 bits
     - ``isqrt(2^20 E)``
   * - ``q1``, ``q2``
     - ``floor(2^34 / s)`` and ``floor(2^26 g / s)``, both below ``2^17``
   * - ``R1``, ``R2``
     - ``(q1 + 1) >> 1`` and ``(q2 + 1) >> 1``

The third constant uses ``1 / (2 - k_a) = 3 D^2 / (2 (D^2 + 4 D - 8))``,
which follows from ``R1^2 = 4 / D`` and avoids a division whose result feeds
another. ``E`` is first cut to 18 significant bits. This is exact for
``D < 4``, where the result is sensitive to ``D``, and costs less than 0.02
LSB above.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Definition
   * - ``h``, ``m``
     - ``h = max(bitlen(E) - 18, 0)``, ``m = E >> h``
   * - ``p``, 28 bits
     - ``(m m) >> 8``
   * - ``b``, signed 30 bits
     - ``p + m 2^(10 - h) - 2^(27 - 2 h)``
   * - ``n``, 30 bits
     - ``3 p``
   * - ``q3``
     - ``floor(2^14 n / b)``, which is ``1 / (2 - k_a)`` in Q2.15
   * - ``1 / (2 - k_a)``
     - 0xFFFF if ``b <= 0``, ``(n >> 4) >= b`` or ``q3 >= 2^17 - 1``,
       otherwise ``(q3 + 1) >> 1``

Over all 2048 ``RING`` values the three constants are within 0.56, 0.52 and
0.51 LSB of their exact values, apart from the saturated ones. The unit test
compares every value with a floating-point computation of ``R1``, ``R2`` and
``k_a = (R1^4 + 3 R2^4) / 4`` and allows an error below 1 LSB, with the
exact ``1 / (2 - k_a)`` limited to 65535 and taken as 65535 for
``k_a >= 2``.

The reset value 0x2DA gives ``PZL_CTX_APSK_RESET`` = 0x53D6_486E_1967, that
is ``R1`` = 0x1967 (0.3969), ``R2`` = 0x486E (1.1317) and ``1 / (2 - k_a)`` =
0x53D6 (1.3099). The constant in ``pzl_ctx_defs.vh`` was computed with the
integer steps above, and the unit test recomputes it from its own model of
these steps after reset.

Schedule
^^^^^^^^

The square root and the divisions are restoring digit recurrences that
produce two bits per step. Each such step forms the partial remainder minus
one, two and three times the divisor (or the three root trials) in parallel
and selects one, so no step has two adders in series. Three times the root is
kept during the square root, in registers for ``3 q`` and ``3 q + 1`` updated
by concatenation and one increment, and ``3 b`` is formed in its own step. The
widest add is the 32-bit subtraction of the ``k_a`` division.

.. list-table::
   :header-rows: 1
   :widths: 15 42 43

   * - Step
     - Radii
     - ``1 / (2 - k_a)``
   * - 0
     - ``g^2``, 11 by 11 multiply
     -
   * - 1
     - ``E``
     -
   * - 2
     - Square root, 2 bits per step, to 12
     - ``h``, ``m``
   * - 3
     -
     - ``m m``, 18 by 18 multiply, shifted terms of ``b``
   * - 4
     -
     - ``p`` plus the linear term, ``n``
   * - 5
     -
     - ``b``
   * - 6
     -
     - ``3 b``, saturation test ``(n >> 4) >= b``
   * - 7 to 15
     -
     - Division, 2 bits per step
   * - 16
     -
     - Rounding and saturation
   * - 13 to 21
     - Both divisions by ``s``, 2 bits per step
     -
   * - 22
     - Rounding
     -
   * - 24
     - Store with ``RING``
     - Store with ``RING``

Step 23 is spare.

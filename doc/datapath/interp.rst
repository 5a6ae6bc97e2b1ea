pzl_interp
----------

The interpolator resamples each carrier from the matched filter rate to two
interpolants per symbol. A timing NCO per carrier decides which input
samples produce an interpolant and at which fractional interval ``mu``, and a
cubic Farrow filter designed for the matched filter's passband computes the
interpolant from the carrier's last four matched filter outputs. Interpolants of a carrier alternate between mid
and on-time. The detector returns one timing correction per on-time
interpolant, which the interpolator queues and applies at an exact sample
count.

Every value below is an integer. ``T``, ``STEP`` and ``W`` are unsigned Q2.30,
so 1.0 is ``2^30``. Corrections are signed Q2.30. Samples and interpolants are
Q1.15. ``floor`` rounds towards minus infinity, which is the ``>>>`` of the
RTL.

Per-carrier state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - State
     - Width
     - Value on first
     - Description
   * - ``T``
     - 32
     - ``0x80000000`` (2.0)
     - Time from the current sample to the next interpolant, in samples
   * - ``ONTIME``
     - 1
     - 1
     - The next interpolant is on-time
   * - ``FIRST``
     - 1
     - 1
     - No interpolant produced since the first token
   * - ``CORR``
     - 32
     - 0
     - Current correction, signed
   * - queue
     - 4 x (32 + 8)
     - empty
     - Pending corrections (value and target count), in arrival order
   * - ``x[n-3..n-1]``
     - 3 x 16 per rail
     - 0
     - Past matched filter outputs
   * - ``STEP``
     - 32
     - kept
     - Active nominal step, loaded from the shadow ``STEP`` register
   * - ``ENABLE``
     - 1
     - kept
     - Active enable, loaded from the shadow ``CFG.ENABLE`` bit
   * - ``MARKED``
     - 1
     - kept
     - The pending commit has been marked

Reset empties the queue and sets ``MARKED`` and ``ENABLE`` to 0 and ``STEP``
to the register reset value. ``T``, ``ONTIME``, ``FIRST``, ``CORR`` and the
history are not reset, because every carrier's first token starts them. A token with
``mf_first`` set loads the first values before it is processed, so only the
states marked "kept" survive a disable and the following enable.

NCO update
~~~~~~~~~~

Every ``mf`` token of carrier ``c`` with sample count ``n`` updates the
carrier's state in the following order. ``pending`` is
``ctx_mark_pending[c]`` in the cycle the token is at the interpolator input.

1. ``strobe = ENABLE and (T < 2^30)``. The sample produces an interpolant
   exactly when ``strobe`` is set, with ``mu = T mod 2^30`` (30 bits).
2. ``ontime = strobe and ONTIME``, and ``itp_first = strobe and FIRST``.
3. ``mark = ontime and pending and not MARKED``. A marked sample loads
   ``STEP`` and ``ENABLE`` from the shadows before step 5, sets ``MARKED`` and
   carries ``itp_apply`` = 1 on its interpolant.
4. If the queue is not empty and the target of its oldest entry equals
   ``n``, that entry is removed and its value becomes ``CORR``.
5. ``W = min(max(STEP + CORR, 2^30), 2^32 - 1)``, where the sum is formed
   without overflow (34 bits, signed).
6. ``T = T + W - 2^30`` if ``T < 2^30``, else ``T = T - 2^30``.
7. On ``strobe``, ``ONTIME`` is inverted and ``FIRST`` is cleared.
8. The sample is shifted into the history.

Because ``W`` is at least 1.0, a sample produces at most one interpolant,
``mu`` stays in ``[0, 1)`` and ``T`` stays in ``[0, 4)``. With ``T`` starting
at 2.0, the first two samples after first produce no interpolant and the
third produces an on-time interpolant with ``mu`` = 0, which equals the
carrier's first sample. ``T`` is updated in the same way while ``ENABLE`` is
0, but no interpolant is produced.

``MARKED`` is cleared in every cycle in which ``ctx_mark_pending[c]`` is low.
``ctx_direct_apply[c]`` makes ``STEP`` and ``ENABLE`` of the carrier equal to
its shadows from the next cycle on, and it is not reported. When a mark loads
``ENABLE`` = 0, the marked on-time interpolant is the carrier's last
interpolant until the next first.

Correction queue
~~~~~~~~~~~~~~~~

A correction that arrives with ``ted_corr_valid`` in cycle ``v`` is appended
to its carrier's queue at the clock edge that ends cycle ``v + 1``. The NCO
update of a sample reads the queue in the cycle after the sample is at the
input, so a correction is used by its target sample if ``ted_corr_valid`` is
high at least one cycle before that sample's ``mf_valid``. The detector sets
the target to ``n + L_T`` (modulo 256) for the on-time interpolant of sample
``n``, with ``L_T = ceil(48 / N)`` (6 at ``N`` = 8, 2 at ``N`` = 32). Only the
oldest entry is compared, and a value stays in ``CORR`` until the next entry
is taken.

A correction must not arrive after its target sample has read the queue, and
it must not find four entries in the queue. The checker reports both cases.
The RTL drops a correction that finds the queue full. A late correction stays
at the head and holds back the entries behind it until the sample count wraps
round to its target.

Farrow filter
~~~~~~~~~~~~~

The interpolant of sample ``n`` is a cubic in ``mu`` over ``x[n-3]``,
``x[n-2]``, ``x[n-1]`` and ``x[n]`` that passes through ``x[n-2]`` at ``mu`` = 0
and through ``x[n-1]`` at ``mu`` = 1, so it is evaluated at ``(n - 2) + mu`` in
the middle interval. The two rails are computed alike. Let ``a = x[n-3]``,
``b = x[n-2]``, ``c = x[n-1]`` and ``d = x[n]`` as 16-bit integers. Every
division below is by a power of two and rounds towards minus infinity, which
is an arithmetic right shift.

.. list-table::
   :header-rows: 1
   :widths: 12 58 12 18

   * - Value
     - Definition
     - Width
     - Scale
   * - ``m``
     - ``min(floor((mu + 2^12) / 2^13), 2^17 - 1)``
     - 17, unsigned
     - ``2^-17``
   * - ``c3``
     - ``floor((56440 (d - a) + 163814 (b - c) + 2^16) / 2^17)``
     - 19
     - ``2^-16``
   * - ``c2``
     - ``floor((175610 a - 331953 b + 159515 c + 6291 d + 2^16) / 2^17)``
     - 19
     - ``2^-16``
   * - ``c1``
     - ``2 (c - b) - c2 - c3``
     - 19
     - ``2^-16``
   * - ``h2``
     - ``c2 + floor((c3 * m + 2^16) / 2^17)``
     - 19
     - ``2^-16``
   * - ``h1``
     - ``c1 + floor((h2 * m + 2^16) / 2^17)``
     - 19
     - ``2^-16``
   * - ``y``
     - ``sat_16(b + floor((h1 * m + 2^17) / 2^18))``
     - 16
     - ``2^-15``

``y`` is the Horner form of ``b + C1 mu + C2 mu^2 + C3 mu^3``, with ``mu``
read as a fraction (``mu / 2^30``) and

* ``C3 = 0.2153 (d - a) + 0.6249 (b - c)``,
* ``C2 = 0.6699 a - 1.2663 b + 0.6085 c + 0.0240 d``,
* ``C1 = (c - b) - C2 - C3``.

These coefficients minimize the interpolation error over the band of
roll-off 0.10 at 2.2 samples per symbol, weighted by the raised-cosine
spectrum. The six integers are ``2^18`` times the coefficients of ``C3`` and
``C2``, rounded to the nearest integer, so ``c3``, ``c2`` and ``c1`` hold twice
``C3``, ``C2`` and ``C1``. The RTL forms their products as shift-add sums over
the canonical signed digits of each integer (``PZL_ITP_*_PLUS`` and
``PZL_ITP_*_MINUS``), which give the same sums, and elaboration stops when the
digits and the integers disagree. Because ``c1`` is derived from the other two, the
fixed-point cubic gives exactly ``b`` at ``m`` = 0 and would give exactly
``c`` at ``m = 2^17``, whatever the rounding of ``c3`` and ``c2``. The
coefficients of ``C2`` sum to 0.0361, not 0, so a constant input ``x`` is
interpolated as ``x (1 - 0.0361 mu (1 - mu))``, which is at most 0.08 dB low
at ``mu`` = 0.5.

For any input the magnitude of ``c3`` stays below 110,200, of ``c2`` and
``h2`` below 168,400, of ``c1`` below 135,600 and of ``h1`` below 153,900, so
every intermediate value fits its 19 bits and only ``y`` is saturated. Before
saturation the cubic can exceed full scale by up to 34 % for full-scale
inputs. ``2 (c - b) - c2`` can overflow 19 bits, but the wrapped sum gives the
correct ``c1``.

Compared with the cubic of ``C3``, ``C2`` and ``C1`` in real arithmetic at the
exact ``mu``, clipped to the Q1.15 range, ``y`` is in error by at most 1.78 LSB
for any input. The terms are the rounding of ``m`` (0.31 LSB from the largest
slope of the cubic, 2.44 full scale per unit of ``mu``, and 0.52 LSB where
``m`` is clamped just below ``mu`` = 1), the rounding of the six integers and
of ``c3`` and ``c2`` (0.26 LSB), of ``h2`` (0.25 LSB), of ``h1`` (0.25 LSB) and
of ``y`` (0.5 LSB).

Outputs and timing
~~~~~~~~~~~~~~~~~~

The interpolant of a sample whose token is at the input in cycle ``s`` is on
``itp_*`` in cycle ``s + 10`` (``PZL_ITP_LAT``), so the order of interpolants
is the order of their samples.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Output
     - Cycle
     - Value
   * - ``itp_valid``, ``itp_slot``
     - ``s + 10``
     - ``strobe`` of the sample, its carrier
   * - ``itp_scnt``
     - ``s + 10``
     - ``mf_scnt`` of the sample
   * - ``itp_ontime``, ``itp_first``, ``itp_apply``
     - ``s + 10``
     - ``ontime``, ``itp_first`` and ``mark`` of the sample
   * - ``itp_i``, ``itp_q``
     - ``s + 10``
     - ``y`` of each rail
   * - ``itp_mark_valid``, ``itp_mark_slot``
     - ``s``
     - ``mark``, the carrier
   * - ``itp_mark_target``
     - ``s``
     - ``n + K_A`` modulo 256, ``K_A = 16 / N + 1``
   * - ``itp_applied_valid``, ``itp_applied_slot``
     - ``s``
     - ``mark``, the carrier

The mark and the apply report are decoded from the input token and the
stored state in the same cycle, so they have no register between ``mf_*``
and the ingress.

Storage
~~~~~~~

The loop state of a carrier is one context word in a ``pzl_ram_1r1w`` array
(``u_context``). The correction queue is a second array (``u_queue.u_entries``)
that only the detector's correction return writes, and ``STEP`` and ``ENABLE``
are a third (``u_active``), loaded from the shadows through ``pzl_cfg_load``.
Everything else that is kept per carrier is in flop rows.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Array
     - Word
     - Large build (N = 32)
     - Small build (N = 8)
   * - ``u_context``
     - 162 bits: ``T`` [31:0], ``CORR`` [63:32], ``x`` I rail [111:64],
       ``x`` Q rail [159:112], ``ONTIME`` [160], ``FIRST`` [161]
     - 32 x 162, four fakeregfile_32x46 tiles
     - 8 x 162, flop rows
   * - ``u_queue.u_entries``
     - 40 bits: value [31:0], target [39:32], row ``4 c + index``
     - 128 x 40, one fakeregfile_128x64 tile
     - 32 x 40, flop rows
   * - ``u_active``
     - 33 bits: ``STEP`` [31:0], ``ENABLE`` [32]
     - 32 x 33, flop rows
     - 8 x 33, flop rows

Every read and write of per-carrier state is listed below for a token in
cycle ``s`` and a correction with ``ted_corr_valid`` in cycle ``v``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - State
     - Read
     - Written
   * - context word
     - ``s - 1``, slot ``mf_pre_slot``
     - ``s + 4``, slot ``slot_s4``
   * - queue head pointer
     - ``s``, slot ``mf_slot``
     - ``s + 1`` on a hit or a first token
   * - queue entry at the head
     - ``s``, row of the head, when the queue holds an entry
     - ``v + 1``, row of the tail
   * - queue tail pointer
     - ``v + 1`` and, by a first token, ``s + 1``
     - ``v + 1``
   * - ``STEP``, ``ENABLE`` (``u_active``)
     - ``s - 1``, slot ``mf_pre_slot``
     - ``s`` by a marked or owing token, or an empty cycle by an owed row
   * - ``MARKED``
     - ``s``
     - ``s`` by a mark, any cycle by ``ctx_mark_pending`` low

The context word of a token's carrier is read with ``mf_pre_valid`` and
``mf_pre_slot`` in cycle ``s - 1`` and is at the array output in cycle ``s``.
It is written back by the edge that ends ``s + 4`` with the state after the
NCO update, whether the sample produced an interpolant or not. The next
token of the carrier reads in ``s + N - 1`` or later, so the write-back is
two cycles inside the ``N - 2`` budget at ``N`` = 8 and needs no bypass. The
sample history is carried from ``s + 1`` to ``s + 4`` for this write.

The active row is read alongside the context word and written at the end of
``s``. A token takes ``STEP`` from the shadows instead of the row when it is
marked or its carrier owes a direct load, and it then writes the row. A
marked token still strobes on the ``ENABLE`` of the row, and an owing token
strobes on the shadow ``ENABLE``. After ``ctx_direct_apply[c]`` the carrier
owes a load until its row is written, either by its next token or in the
first cycle without a token in which the slot position is ``c`` and no token
of ``c`` reads the array. The slot position follows the tokens and counts on
by one in every empty cycle, so the row is written within ``2N`` cycles, the
load window in which ``pzl_ctx`` keeps the shadows unchanged and no token of
the carrier is marked. ``pzl_interp_checker`` asserts this bound, that no
token is marked while its carrier owes a load, and that the array is never
written and read on the same row in one cycle.

A token with ``mf_first`` set uses the initial values and ignores the word it
reads, and every other token reads the word that the carrier's previous
token wrote. The context array therefore needs no valid bit, and no output
depends on its power-up contents.

Each carrier has a 3-bit head and a 3-bit tail pointer in flops, so the
queue holds ``tail - head`` entries (modulo 8). An accepted correction is
written at row ``tail`` and increments the tail. The head entry is read in
cycle ``s`` and compared with the count in ``s + 1``, where a hit increments
the head. A first token sets the head to the tail, which empties the queue
without writing the array. Only rows between head and tail are read, so
stale rows are never used.

The head entry is read only when the queue holds an entry in cycle ``s``.
A correction appended to an empty queue in cycle ``s`` is written to the
row that the head points at, which a synchronous-read array cannot return
in that cycle. That entry is taken from the push register instead
(``bypass_s1``). This is the only bypass of the unit.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Flop rows per carrier
     - Width
     - Reason
   * - owed load
     - 1
     - Set by ``ctx_direct_apply``, which can flag any number of carriers in
       one cycle (``pzl_cfg_load``)
   * - ``MARKED``
     - 1
     - Cleared in every cycle in which ``ctx_mark_pending[c]`` is low
   * - queue head, queue tail
     - 3 + 3
     - Owned by the NCO side and the push side, read by both in the same
       cycle

``pzl_interp_checker`` asserts that no context read of a carrier is issued
between that carrier's previous read and its write-back, and that no queue
head is read before the previous token of the carrier has updated it.

pzl_demap
---------

The demapper turns each derotated symbol into hard decisions and max-log
LLRs. The LLR scale comes from an M2M4 estimate of signal and noise power
per carrier. The averages are updated in a short read-modify-write at the
entry of the unit, and the values that a symbol read (the averages through
the previous symbol) travel with it through ``pzl_sqrt`` and ``pzl_recip``
to the LLR stage, so ``D_E`` is 1 without a per-carrier queue.

Below, ``bitlen(v)`` is the number of bits of an unsigned ``v`` without
leading zeros (``bitlen(0) = 0``), and ``isqrt(v)`` is ``floor(sqrt(v))``.

Per-carrier state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - State
     - Width
     - Meaning
   * - ``M2``
     - 25
     - Average of ``p2`` with 8 fraction bits
   * - ``M4``
     - 38
     - Average of ``p4`` with 4 fraction bits
   * - ``count``
     - 15
     - Symbols in the averages, saturating at 32767
   * - ``hold_gain``
     - 18
     - Held gain mantissa ``G``
   * - ``hold_exp``
     - 5
     - Held gain exponent ``H``
   * - ``esn0``
     - 16
     - Es/N0 used by the last symbol, unsigned Q8.8, read back as
       ``dmp_esn0`` and ``ESN0``
   * - ``hold_amp``
     - 16
     - Held amplitude mantissa ``a``
   * - ``hold_pairs``
     - 4
     - Held amplitude exponent ``j``
   * - active ``MOD``, ``APSK``
     - 2, 48
     - Active copy of the committed fields

After reset every state reads as zero. The active copy has no reset value,
because the direct apply that enables a carrier loads it before the
carrier's first symbol.

Storage
~~~~~~~

The state is held in five arrays behind ``pzl_ram_1r1w``, one per write
stage and field group, and in flop rows. Stages are counted from ``d0``, the
cycle after ``cpr_valid``. Every read is issued one cycle ahead of the stage
that uses the word, with the slot of the stage before (``cpr_slot`` for
``d0``).

.. list-table::
   :header-rows: 1
   :widths: 22 26 10 10 32

   * - Array
     - Fields
     - Read for
     - Written
     - Storage at N = 8 and 32
   * - averages
     - ``M2``, ``M4``, ``count`` (78 bits)
     - ``d0``
     - end of ``d10``
     - ``pzl_ram_1r1w``, flop rows
   * - held amplitude
     - ``hold_amp``, ``hold_pairs`` (20 bits)
     - ``d39``
     - end of ``d39``
     - ``pzl_ram_1r1w``, flop rows
   * - held gain
     - ``hold_gain``, ``hold_exp`` (23 bits)
     - ``d43``
     - end of ``d43``
     - ``pzl_ram_1r1w``, flop rows
   * - ``esn0``
     - 16 bits
     - ``d43``
     - end of ``d43``
     - Flop rows with reset, read back over APB
   * - active configuration
     - ``MOD``, ``APSK`` (50 bits)
     - ``d0``
     - end of ``d0``
     - ``pzl_ram_1r1w``, flop rows (400 and 1,600 bits)
   * - active radii
     - ``APSK[31:0]`` (32 bits)
     - ``d35``
     - end of ``d35``
     - ``pzl_ram_1r1w``, flop rows (256 and 1,024 bits)

The averages, held amplitude and held gain arrays each have a valid bit per
carrier in flops, cleared by reset and set by the first write of the
carrier's word. While it is clear the word reads as
zero, which is the reset state, so no output depends on the power-up content
of the arrays. The averages' bit is also cleared by an owed load that restarts
the averages. Every array is below the 4,096 bits at which
``pzl_ram_1r1w`` places register-file tiles, so all of them are gated flop
rows in both builds.

The two active arrays have one write port each, and each is written by its
own ``pzl_cfg_load`` at its load stage (``d0`` and ``d35``). Both are
written only from ``ctx_shadow_cfg`` and ``ctx_shadow_apsk`` of the written
row, selected by one slot multiplexer per stage that also serves the loading
token. The configuration array keeps the radii as well, because the restart
decision in ``d0`` compares all of ``APSK``. The arrays have no valid bit. A
token that does not load always reads a row written since reset, which is
asserted.

A token writes each word at most 11 cycles after ``cpr_valid``, within the
symbol-rate budget of ``2N - 2`` cycles, so the next token of the carrier,
at least ``2N`` cycles later, reads the new word. There is no bypass.

Configuration
~~~~~~~~~~~~~

A token with ``apply`` set takes ``MOD`` and ``APSK`` of its carrier from
``ctx_shadow_cfg`` and ``ctx_shadow_apsk`` in ``d0`` and the radii again in
``d35``, where the metrics use them, and writes both active rows. So no
constant travels down the pipeline. This relies on the shadows of a pending
carrier being locked until its marked symbol has reached the output FIFO,
which the bound checker asserts for every marked token from ``d0`` until it
leaves the unit. ``dmp_applied_valid`` is high in ``d0`` of a marked token
only. ``LLR_SCALE`` and ``EST`` are sampled when the token enters the unit.

``ctx_direct_apply`` marks each flagged carrier as owing a load in both
``pzl_cfg_load`` blocks. The owed row is written from the shadows at the
load stage, either by the carrier's next token, which then also takes its
fields from the shadows, or in the first cycle without a token in which the
block's slot position is the carrier. Both loads of a carrier are done within
the ``2N`` cycles for which ``pzl_ctx`` keeps the direct commit pending,
which is asserted when pending clears. While a load is owed, the
configuration array reads the row of the next slot position in every cycle
that has no read for a token, so that an owed load there can compare the
old fields with the shadows.

The averages restart when a token has ``first`` set, and when a load of the
configuration array (marked or owed) changes ``MOD`` or ``APSK``. A restart
sets ``count`` to 0. A loading token restarts its own averages, so it
already sees ``count`` = 0. An owed load without a token clears the
averages' valid bit of the carrier instead. No token of the carrier is in
the unit between the direct apply and that load, so the carrier's next
token sees the same averages as if they had been cleared at the direct
apply. The first comparison after reset may see the power-up contents of
the array, but it can at most clear a valid bit that reset has already
cleared.

``ctx_shadow_apsk`` carries three unsigned Q2.14 constants that the ring
ratio unit derives from ``RING`` (``gamma``): ``[15:0]`` the inner radius
``R1 = 2 / sqrt(1 + 3 gamma^2)``, ``[31:16]`` the outer radius
``R2 = gamma R1`` and ``[47:32]`` ``1 / (2 - k_a)`` with
``k_a = (4 R1^4 + 12 R2^4) / 16``. The estimator uses ``[47:32]`` and the
16-APSK metrics use the radii. Any 16-bit value is accepted, so the
arithmetic below saturates where a constant outside the range of the ring
ratio unit could overflow it.

Estimator update
~~~~~~~~~~~~~~~~

Let ``n`` be the carrier's ``count`` as read (0 after a restart) and
``z = (z_I, z_Q)`` the input symbol. The symbol is folded into the averages
with weight ``2^-w``:

``p2 = min((z_I^2 + z_Q^2) >> 14, 2^17 - 1)``

``p4 = p2 p2``

``w = min(bitlen(n), SHIFT)``

``M2' = M2 + step(256 p2 - M2)``

``M4' = M4 + step(16 p4 - M4)``

``count' = min(n + 1, 32767)``

with ``step(v) = v`` for ``w = 0`` and ``step(v) = (v + 2^(w-1)) >>> w``
otherwise. The steps are rounded because a floored step makes an average
settle ``2^(w-1)`` LSB low, which is a large error for ``M4`` at low
amplitude.

``SHIFT``, ``FLOOR`` and ``M2MIN`` are the fields of ``EST``. The first
symbol after a restart has ``w = 0`` and sets each average to its own
value, and ``w`` is ``ceil(log2(n + 1))`` until it reaches ``SHIFT``, so the
weights always sum to one. At ``A_NOM``, ``p2`` is 4096.

Scale
~~~~~

The scale of a symbol is computed from ``M2``, ``M4`` and ``n`` as read, in
a floating format so that the square roots and the reciprocal work on
normalized operands.

#. ``j`` is the largest integer in ``[0, 13]`` for which ``M2 4^j < 2^26``.
#. ``m = (M2 4^j) >> 11``, 15 bits.
#. ``X = min((M4 16^j) >> 10, 2^31 - 1)``.
#. ``R0 = max(2 m^2 - X, 0)``, the radicand for ``k_a = 1``.
#. ``R = min((R0 C) >> 14, 2^32 - 1)``, with ``C`` = ``APSK[47:32]`` for
   16-APSK and ``C`` = 16384 (``k_a`` = 1) for the other modulations, so
   ``R = R0`` for them.
#. ``S = isqrt(R)``, the signal power in units of ``m``.
#. ``N = max(m - S, max(m >> FLOOR, 1))``, the noise power.
#. ``e`` is the integer in ``[1, 15]`` with ``2^15 <= N 2^e < 2^16``.
#. ``r = floor((2^31 - 1) / (N 2^e))`` from ``pzl_recip``, so
   ``2^15 <= r < 2^16``.
#. ``a = isqrt(S 2^15)``, the amplitude, from a second ``pzl_sqrt``. The
   amplitude in input units is ``A = a 2^(1 - j)``.
#. ``G = (a r) >> 14`` (18 bits) and ``H = j + e``.
#. ``q = min((S r) >> (23 - e), 65535)``, Es/N0 in Q8.8.

In these terms the amplitude over noise power ``A / N`` in input units is
``G 2^(H - 33)``, and Es/N0 is ``S / N``. The modulation enters the scale
through ``C`` only. Because ``m`` has at least 13 bits, ``N`` is resolved to
about ``(1 + Es/N0) 2^-13`` of itself, which is about 1% at 20 dB. With ``SHIFT`` = 8 the rounded steps leave a noise of about
3.3 LSB on each average. This is negligible for ``M4``, and for ``M2`` at a
quarter of ``A_NOM`` it is about 0.4 LSB of ``m``.

The estimate is used when ``n >= 64`` and ``M2 >= 256 M2MIN``. Otherwise the
carrier holds its scale. The held values take effect as follows, at the LLR
stage of each token:

#. A token with ``first`` set first replaces the held values by the default
   ``hold_gain`` = 163840, ``hold_exp`` = 6, ``esn0`` = 2560,
   ``hold_amp`` = 16384 and ``hold_pairs`` = 2, which is ``A = A_NOM`` at
   Es/N0 = 10 dB.
#. If the estimate is used, ``(G, H, q, a, j)`` is written to
   ``(hold_gain, hold_exp, esn0, hold_amp, hold_pairs)``.
#. The symbol uses the held values after these steps.

The restart rule keeps the held scale across an apply, so a modulation
change demaps with the previous scale until the new averages cover 64
symbols.

LLRs and decisions
~~~~~~~~~~~~~~~~~~

With ``G`` and ``H`` the gain that the symbol uses, ``SCALE`` the unsigned
Q8.8 value in ``LLR_SCALE[15:0]`` and ``K`` the modulation constant:

``F = ((K SCALE) >> 14) G``, 36 bits

``f = max(bitlen(F) - 18, 0)``, ``F_m = F >> f``, ``T = 41 - f - H``

``LLR_b = sat_6(round(c_b F_m 2^-T))``

in which ``round(v)`` is ``floor(v + 1/2)`` and is exact for ``T <= 0``.
Every ``c_b`` is a signed integer in ``[-2^17, 2^17 - 1]``. The LLR, hard
decision and constants per modulation are

.. list-table::
   :header-rows: 1
   :widths: 14 14 30 42

   * - ``MOD``
     - ``K``
     - ``c_b``
     - Hard decision
   * - BPSK
     - 65536 (4)
     - ``c_0 = z_I``
     - ``b0 = 1`` when ``z_I < 0``
   * - QPSK
     - 46341 (2 sqrt 2)
     - ``c_0 = z_I``, ``c_1 = z_Q``
     - ``b0 = 1`` when ``z_I < 0``, ``b1 = 1`` when ``z_Q < 0``
   * - 8-PSK
     - 32768 (2)
     - ``c_b = rnd(D_b)`` for ``b`` = 0 to 2
     - ``b_i = 1`` when ``D_i < 0``
   * - 16-APSK
     - 32768 (2)
     - ``c_b = rnd(D_b)`` for ``b`` = 0 to 3
     - ``b_i = 1`` when ``D_i < 0``

This is ``(K / 2^14) (SCALE / 256) (A / N) c_b``, positive for a 0, with the
labelling of EN 302 307-1, clause 5.4. For BPSK (points ``+-A``) and QPSK
(``A (+-1 +- j) / sqrt(2)``) it is the exact max-log LLR. For 8-PSK and
16-APSK the max-log LLR is ``(2 A / N) (max_0 v - max_1 v)``, where ``v(s) =
rho_s p_s - A rho_s^2 / 2`` for a point ``s`` of radius ``rho_s`` (1 for
8-PSK) and ``p_s`` is the projection of ``z`` onto its angle. ``max_0`` and
``max_1`` run over the points whose bit ``b`` is 0 and 1. ``D_b`` is this
difference in units of 1/4 of an input LSB, and

``rnd(D) = min(max(floor((D + 2) / 4), -2^17), 2^17 - 1)``

The reset value of ``LLR_SCALE`` is 0x00000200 (2.0), so one LLR step is half
a unit of natural log-likelihood.

In the two subsections below, ``>>`` of a signed value rounds toward minus
infinity, ``-v`` of a rounded value ``v`` is its exact negation, and the
constants are ``K45`` = 46341, ``C15`` = 63303 and ``S15`` = 16962
(``2^16`` times ``cos 45``, ``cos 15`` and ``sin 15`` degrees, rounded to
nearest).

8-PSK
^^^^^

The label ``b0 b1 b2`` of the point at angle ``k 45`` degrees is 001, 000,
100, 110, 010, 011, 111 and 101 for ``k`` = 0 to 7. The projections onto the
eight angles are ``+-i``, ``+-u``, ``+-q`` and ``+-v`` with

``i = 4 z_I``, ``q = 4 z_Q``

``u = ((z_I + z_Q) K45) >> 14``, ``v = ((z_Q - z_I) K45) >> 14``

and ``D_b = max(P_b) - max(M_b)`` with

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Bit
     - ``P_b`` (bit 0)
     - ``M_b`` (bit 1)
   * - b0
     - ``i, u, -i, -u``
     - ``q, v, -q, -v``
   * - b1
     - ``i, u, q, -v``
     - ``v, -i, -u, -q``
   * - b2
     - ``u, q, v, -i``
     - ``i, -u, -q, -v``

``LLR3`` and ``b3`` are 0.

16-APSK
^^^^^^^

Bits b2 and b3 of the label select the quadrant (b2 = 1 for a negative I
coordinate, b3 = 1 for a negative Q coordinate), and ``b0 b1`` selects the
point ``k`` within the quadrant. In the first quadrant, point 0 (``b0 b1`` =
00) is on the outer ring at 45 degrees, point 1 (01) on the outer ring at 15
degrees, point 2 (10) on the outer ring at 75 degrees and point 3 (11) on the
inner ring at 45 degrees. The metrics are computed on the folded symbol
``x = |z_I|``, ``y = |z_Q|``, for the point in the quadrant of ``z``
(``alpha``), its mirror across the Q axis (``beta``) and its mirror across
the I axis (``gamma``).

Projections, in half LSB, for ``n`` = 0 to 2:

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - ``n``
     - ``pa_n``
     - ``pb_n``
     - ``pg_n``
   * - 0
     - ``((x + y) K45) >> 15``
     - ``((y - x) K45) >> 15``
     - ``((x - y) K45) >> 15``
   * - 1
     - ``(x C15 + y S15) >> 15``
     - ``(y S15 - x C15) >> 15``
     - ``(x C15 - y S15) >> 15``
   * - 2
     - ``(x S15 + y C15) >> 15``
     - ``(y C15 - x S15) >> 15``
     - ``(x S15 - y C15) >> 15``

Point ``k`` uses projection ``n_k`` and radius ``rho_k`` with ``(n, rho)`` =
``(0, R2)``, ``(1, R2)``, ``(2, R2)`` and ``(0, R1)`` for ``k`` = 0 to 3.
The ring terms, with ``a = hold_amp`` and ``j = hold_pairs`` after the hold
steps above, are

``Q_1 = (R1 R1) >> 14``, ``Q_2 = (R2 R2) >> 14``

``t_r = (a Q_r) >> (12 + j)``

which is ``2 A R_r^2`` in quarter LSB. With ``t_k`` the term of the ring of
point ``k``, the metrics in quarter LSB are

``alpha_k = ((rho_k pa_n) >> 13) - t_k``

``beta_k = ((rho_k pb_n) >> 13) - t_k``

``gamma_k = ((rho_k pg_n) >> 13) - t_k``

with ``n = n_k``, and with ``s_I = 1`` when ``z_I < 0`` and ``s_Q = 1`` when
``z_Q < 0``:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - ``D_b``
   * - b0
     - ``max(alpha_0, alpha_1) - max(alpha_2, alpha_3)``
   * - b1
     - ``max(alpha_0, alpha_2) - max(alpha_1, alpha_3)``
   * - b2
     - ``max(alpha) - max(beta)``, negated when ``s_I = 1``
   * - b3
     - ``max(alpha) - max(gamma)``, negated when ``s_Q = 1``

where ``max(alpha)`` is the largest of ``alpha_0`` to ``alpha_3``. Because
every rounding is monotonic, ``max(alpha)`` is never below ``max(beta)`` or
``max(gamma)``, so ``b2`` and ``b3`` are 1 only for a negative ``z_I`` or
``z_Q``.

Output and timing
~~~~~~~~~~~~~~~~~

``dmp_valid`` follows ``cpr_valid`` by exactly 52 cycles. ``dmp_llr``
holds ``LLR0`` in ``[5:0]`` to ``LLR3`` in ``[23:18]`` with unused LLRs
zero, ``dmp_hard`` bit ``i`` is ``b_i`` with unused bits zero, and
``dmp_mod``, ``dmp_apply``, ``dmp_tlock`` and ``dmp_clock`` are the token's.
Every pipeline register bank has its own ``pzl_clock_gate``, opened by the
valid of the token that enters the stage, so outside the cycles with
``dmp_valid`` high the output fields keep the last token's values.

The 8-PSK and 16-APSK metrics are computed in ``pzl_demap_metric``, which
holds two layout blocks: ``pzl_demap_project`` (folded symbol, products
and projections, ``d36`` to ``d39``) and ``pzl_demap_maxlog`` (ring
products and terms, point metrics, maxima and differences, ``d39`` to
``d47``). Each keeps its own stage valids.

The averages meet the token in ``d0`` and are written ten cycles later,
because the 40-bit difference, rounding and sum of the ``M4`` update each
take two stages. The product ``R0 C`` is formed from two 16-bit partial
products and one 32-bit sum in the two stages ahead of the first square
root. The held scale and ``esn0`` are used and written in ``d43``, and the
held amplitude in ``d39``, where the second square root delivers ``a``.
Symbols of one carrier are at least 16 cycles apart, so each symbol sees the
values written by the previous one. ``K SCALE`` is formed in ``d1`` from
registered operands.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Register
     - Reset
     - Fields
   * - ``LLR_SCALE``
     - 0x00000200
     - ``[15:0]`` unsigned Q8.8
   * - ``EST``
     - 0x00004088
     - ``SHIFT`` 8, ``FLOOR`` 8, ``M2MIN`` 64

Square root and reciprocal
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pzl_sqrt #(W)`` returns ``isqrt(x)`` of a ``2W``-bit unsigned input by the
restoring digit recurrence, one result bit per stage, ``W`` cycles after the
input. ``pzl_recip #(W)`` returns ``floor((2^(2W-1) - 1) / d)`` for
``2^(W-1) <= d < 2^W`` by the restoring division recurrence, one quotient bit
per stage, ``W`` cycles after the input. Both are exact, and both take a
valid that travels with the data. The demapper uses ``W`` = 16.

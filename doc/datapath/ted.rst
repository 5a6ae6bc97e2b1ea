pzl_ted
-------

The timing error detector receives the interpolants of every carrier, which
alternate between mid and on-time. A mid interpolant is stored for its
carrier and produces no output. An on-time interpolant ``x_k`` runs the
modified Gardner detector

``u_k = Re[(n(x_(k-1)) - n(x_k)) * conj(x_(k-1/2))]``

where ``n(x)`` is the normalizer selected by ``CFG.MU``, updates the
carrier's PI loop filter and timing lock detector, returns one correction to
the interpolator and passes ``x_k`` on as a symbol token. The normalizers are
scaled so that ``n(x) = x`` at the nominal magnitude ``A_NOM`` = 8192:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - ``CFG.MU``
     - mu
     - ``n(x)``
   * - 0 or 3
     - 1
     - ``x``, the original Gardner detector
   * - 1
     - 0
     - ``A_NOM * x / |x|``
   * - 2
     - -1
     - ``A_NOM^2 * x / max(|x|^2, R)`` with the clamp ``R`` from ``RHO_MIN``

A zero interpolant gives ``n(0) = 0`` in every mode. The modified detectors
(mu = 0 and -1) have an unbiased S-curve, but mu = 0 suffers self-noise when
the envelope is not constant [Gappmair, Cioni, Corazza and Koudelka,
"Symbol-Timing Recovery with Modified Gardner Detectors"]. Mu = 1 is
therefore recommended for 16-APSK, and it is the reset value of ``CFG.MU``.
For PSK at small roll-off, mu = -1 should be programmed, because the
self-noise of mu = 1 at roll-off 0.1 costs about 0.4 dB of 8-PSK
implementation loss at 2.2 samples per symbol (:doc:`../verification`,
implementation loss breakdown).

Every value below is an integer. Interpolants are Q1.15, corrections are
signed Q2.30 in input samples, so 1.0 is ``2^30``. ``floor`` rounds towards
minus infinity, ``sat_w`` clips to a ``w``-bit signed range and ``clip(x, a,
b)`` to ``[a, b]``.

Per-carrier state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 16 60

   * - State
     - Width
     - Value on first
     - Description
   * - ``MID``
     - 2 x 16
     - 0
     - Last mid interpolant
   * - ``PREV``
     - 2 x 16
     - none
     - ``n(x)`` of the last on-time interpolant
   * - ``INTEG``
     - 30
     - 0
     - Loop integrator, signed, in units of ``2^-35`` samples
   * - ``SP``
     - 31
     - 0
     - Lock detector power accumulator, unsigned
   * - ``SA``
     - 31
     - 0
     - Lock detector deviation accumulator, unsigned
   * - ``AGE``
     - 16
     - 0
     - On-time interpolants since first, saturating at 65535
   * - ``LOCK``
     - 1
     - 0
     - Timing lock, exported on ``ted_lock[c]``
   * - ``HREF``
     - 16
     - 0
     - Hop reference, mean ``vp`` of the last complete hop window, unsigned
   * - ``HSUM``
     - 24
     - 0
     - Sum of ``vp`` over the current hop window, unsigned
   * - ``HDIF``
     - 25
     - 0
     - Spread difference summed over the current hop window, signed
   * - ``HPOS``
     - 8
     - 0
     - On-time interpolants in the current hop window, unsigned
   * - ``HOP``
     - 3
     - 0
     - Corrections of a hop still to be sent, unsigned
   * - ``CONFIG``
     - 63
     - kept
     - Active configuration: ``CFG.MU``, the ``TLOOP`` fields, ``TPULL`` and
       the ratio ``G`` from ``STEP``

The first on-time interpolant after ``itp_first`` is the carrier's *first
symbol*. It is processed with every state at its value on first. The
interpolator sets ``itp_first`` on an on-time interpolant, and that
interpolant's ``MID`` is then 0. If ``itp_first`` arrives on a mid
interpolant instead, that mid interpolant is stored and the next on-time
interpolant is the first symbol and carries ``ted_first``.

Reset sets ``LOCK`` to 0, and ``ctx_direct_apply[c]`` clears ``LOCK`` of
carrier ``c``, so a carrier that is enabled again does not show the lock of
its previous run. ``CONFIG``, ``INTEG``, ``SP``, ``SA``, ``AGE``, the hop state and ``MID``
have no reset. The first symbol never reads the loop and lock state, and
``CONFIG`` is always loaded before a carrier's first token, because a
carrier is disabled after reset and the commit that enables it is a direct
apply. ``PREV`` reads as 0 until it is written after reset, which is its
value in the model at power-up (see Storage).

Configuration
~~~~~~~~~~~~~

Every on-time interpolant uses the ``CONFIG`` row of its carrier as it stands
when the interpolant enters. The row is read in the cycle before
``itp_valid`` with ``itp_pre_slot``, and ``MU``, the gains and ``TPULL`` then
travel with the token to the stages that use them. An on-time interpolant
with ``itp_apply`` takes the fields from ``ctx_shadow_cfg``,
``ctx_shadow_tloop``, ``ctx_shadow_tpull`` and ``ctx_shadow_step`` instead,
writes them into its row in the cycle of its ``itp_valid`` and is itself
processed with the new values. It reports the load with ``ted_applied_valid`` in the cycle after its
``itp_valid``. Reserved bits of ``TLOOP`` (``[15:13]`` and ``[30:29]``) are
ignored. The ratio ``G`` is
formed from the shadow ``STEP``, read as a 32-bit unsigned integer, when the
row is loaded:

``G = floor((STEP + 2^22) / 2^23)``, 10 bits unsigned

so ``G`` = 256 for ``STEP`` = 2.0 (4 samples per symbol) and ``G`` is at most
512.

The interpolator loads its own ``STEP`` at the same marked interpolant, so
``G`` always belongs to the nominal step that the carrier runs with.

``ctx_direct_apply[c]`` marks carrier ``c`` as owing a load in
``pzl_cfg_load``. The row is written from the shadows by the carrier's next
interpolant, mid or on-time, or in an earlier cycle without ``itp_valid`` in
which the slot position is ``c`` and ``itp_pre_slot`` does not announce
``c``. An on-time interpolant that finds its carrier owing takes the shadow
fields like a marked one but produces no apply report. A direct apply is
only issued when no token of the carrier is in the pipeline, and the commit
stays pending, so the shadows are held, until the owed row has been written.
The result is therefore the same as a load at the direct apply.

The global registers ``TLOCK`` and ``RHO_MIN`` are sampled for each on-time
interpolant in the cycle after its ``itp_valid`` and travel with it. Bits
``[31:16]`` of ``RHO_MIN`` are ignored.

A change of ``MU`` needs no restart. ``PREV`` still holds ``n(x)`` of the
old mode, so the first difference after the change mixes the two
normalizers, and the following symbols use the new mode only.

Normalizer
~~~~~~~~~~

The normalizer sits between entry and the detector and is 20 stages deep
for every mode, so the correction latency does not depend on mu. The
on-time interpolant enters ``pzl_cordic`` (mu = 0) or
``pzl_ted_norm_recip`` (mu = -1) from the entry register, and both return
their result after 19 stages. The last stage selects the result of the
token's mode, or the delayed ``x`` for mu = 1. Each normalizer takes only
the tokens of its own mode. Its inputs and stage registers hold for every
other token.

mu = 0
^^^^^^

The vector is folded into the right half-plane and shifted up so that its
larger component fills the range. Sixteen CORDIC iterations in vectoring
mode bring ``(X, Y)`` onto the real axis. In the same stages, the opposite
micro-rotations turn a gain-compensated start vector ``(P, Q)``, which then
ends at ``A_NOM * x / |x|``. With ``x = (i, q)``:

.. list-table::
   :header-rows: 1
   :widths: 16 70 14

   * - Value
     - Definition
     - Width
   * - ``a``, ``b``
     - ``(-i, -q)`` if ``i < 0``, else ``(i, q)``
     - 17
   * - ``L``
     - The largest integer in ``[0, 16]`` with ``a * 2^L < 2^16`` and
       ``-2^16 <= b * 2^L < 2^16``
     - 5, unsigned
   * - ``X_0``, ``Y_0``
     - ``a * 2^(L+6)``, ``b * 2^(L+6)``
     - 25
   * - ``P_0``, ``Q_0``
     - ``-C`` if ``i < 0``, else ``C``, and 0
     - 25
   * - ``n_i``, ``n_q``
     - ``floor((P_16 + 2^9) / 2^10)``, ``floor((Q_16 + 2^9) / 2^10)``, or
       0 for both if ``i`` and ``q`` are 0
     - 16

Iteration ``k`` runs from 0 to 15, with ``s_k = 1`` if ``Y_k >= 0`` and
``s_k = -1`` otherwise:

``X_(k+1) = X_k + s_k * floor(Y_k / 2^k)``

``Y_(k+1) = Y_k - s_k * floor(X_k / 2^k)``

``P_(k+1) = P_k - s_k * floor(Q_k / 2^k)``

``Q_(k+1) = Q_k + s_k * floor(P_k / 2^k)``

The start value ``C`` = 5094007 is ``A_NOM * 2^10 / K`` rounded to the
nearest integer, where ``K`` = 1.6467603 is the CORDIC gain of 16
iterations. No value exceeds its width. ``|n_i|`` and ``|n_q|`` are at most
``A_NOM``, and each rail is within 1 LSB of ``A_NOM * x / |x|`` for every
non-zero input, the smallest magnitudes and full scale included.

mu = -1
^^^^^^^

``|x|^2`` is clamped from below at ``R``, normalized to ``[2^31, 2^32)`` and
inverted with a table seed and one Newton-Raphson step. The reciprocal
multiplies ``x`` and the normalizing shift is undone with rounding and
saturation:

.. list-table::
   :header-rows: 1
   :widths: 16 70 14

   * - Value
     - Definition
     - Width
   * - ``P``
     - ``i^2 + q^2``
     - 32, unsigned
   * - ``R``
     - ``RHO_MIN[15:0] * 2^12``
     - 28, unsigned
   * - ``D``
     - ``max(P, R)``
     - 32, unsigned
   * - ``z``
     - Number of leading zeros of ``D`` as a 32-bit word, 0 to 31
     - 5, unsigned
   * - ``M``
     - ``D * 2^z``
     - 32, unsigned
   * - ``j``
     - ``floor(M / 2^23) - 256``
     - 8, unsigned
   * - ``T_j``
     - ``floor((2^27 + 513 + 2j) / (1026 + 4j))``
     - 17, unsigned
   * - ``m``
     - ``floor(M / 2^14)``
     - 18, unsigned
   * - ``c``
     - ``2^18 - floor(m * T_j / 2^17)``
     - 18, unsigned
   * - ``r``
     - ``floor(T_j * c / 2^17)``
     - 17, unsigned
   * - ``n_i``, ``n_q``
     - ``sat_16(floor((i * r * 2^z + 2^21) / 2^22))``, the same with ``q``,
       or 0 for both if ``i`` and ``q`` are 0
     - 16

``T_j`` is ``2^26 / (513 + 2j)`` rounded to the nearest integer, the
reciprocal of the middle of table interval ``j``, and the table is a
constant computed at elaboration. ``r`` approximates ``2^48 / M`` and lies in
``[2^16, 2^17)``. Each rail is within 1 LSB of ``sat_16(A_NOM^2 * x /
max(|x|^2, R))`` for every non-zero input and every ``RHO_MIN``. A zero
input gives 0 even when ``RHO_MIN`` is 0, where ``D`` would be 0.

``R`` is a squared magnitude in units of ``2^12`` LSB^2. The reset value
``0x400`` gives ``R = 2^22 = A_NOM^2 / 16``, so the clamp acts below ``|x| =
A_NOM / 4`` = 2048, where ``|n|`` reaches its largest value of 32768 and the
rails just saturate. A smaller ``RHO_MIN`` lets ``n`` saturate for small
samples, and ``RHO_MIN`` = 0 removes the clamp.

Detector
~~~~~~~~

``PREV`` is read and written in the stage at the normalizer output, and
``MID`` is the value latched when the on-time interpolant entered, so two
on-time interpolants of a carrier only need to be ``2N`` cycles apart. Per
rail, with ``m`` the mid interpolant:

.. list-table::
   :header-rows: 1
   :widths: 14 62 10 14

   * - Value
     - Definition
     - Width
     - Note
   * - ``d``
     - ``PREV - n(x_k)``, or 0 on the first symbol
     - 17
     - per rail
   * - ``p``
     - ``d * m``
     - 32
     - per rail
   * - ``u``
     - ``sat_18(floor((p_i + p_q + 2^(U-1)) / 2^U))``
     - 18
     - 

The shift ``U`` is 13 for mu = 1, 15 for mu = 0 and 16 for mu = -1. The two
extra shifts bring the slope of ``u`` at the nominal level close to that of
mu = 1 (see Gain setting), so one set of gains suits every mode.

``PREV`` is then replaced by ``n(x_k)``. The first symbol therefore has
``u = 0``. A positive ``u`` means the interpolants are early.

Loop filter
~~~~~~~~~~~

``TLOOP`` holds the proportional gain ``Kp = KP_MANT * 2^-(KP_SHIFT + 8)`` and
the integral gain ``Ki = KI_MANT * 2^-(KI_SHIFT + 8)``, both in input samples
per unit of ``u * 2^-13`` for a carrier at 4 samples per symbol. Both gains
are multiplied by ``G / 256``, which is ``STEP / 2`` to within 1/512, so the
loop bandwidth does not depend on the ratio (see Gain setting). ``TPULL`` is
the integrator range in Q2.30.

.. list-table::
   :header-rows: 1
   :widths: 14 64 8 14

   * - Value
     - Definition
     - Width
     - Scale
   * - ``kp``
     - ``KP_MANT * G``
     - 17, unsigned
     - 
   * - ``ki``
     - ``KI_MANT * G``
     - 17, unsigned
     - 
   * - ``ap``
     - ``u * kp``
     - 36
     - 
   * - ``ai``
     - ``u * ki``
     - 36
     - 
   * - ``prop``
     - ``sat_32(floor(ap * 2^(1 - KP_SHIFT)))``
     - 32
     - ``2^-30``
   * - ``inc``
     - ``sat_31(floor(ai * 2^(6 - KI_SHIFT) + 1/2))``
     - 31
     - ``2^-35``
   * - ``corr``
     - ``sat_32(prop + floor(INTEG / 2^5) + h * G * 2^19)``
     - 32
     - ``2^-30``
   * - ``INTEG'``
     - ``clip(INTEG + inc, -TPULL * 2^5, TPULL * 2^5)``
     - 30
     - ``2^-35``

``kp`` and ``ki`` fit 17 bits because ``G`` is at most 512. With ``G`` = 256
every value equals the unscaled filter ``prop = floor(u * KP_MANT * 2^(9 -
KP_SHIFT))``. For ``KI_SHIFT`` up to 6 the product in ``inc`` is exact and the
half is dropped by the floor. ``corr`` uses the integrator before the update, and ``h`` is the hop flag of
the symbol (see Half-symbol hop).
It is sent as ``ted_corr_value``, and the interpolator adds it to ``STEP`` for every
interpolant until the next correction, so a positive correction lengthens the
interpolant period and makes the following interpolants later.

``TPULL`` limits only the integrator. The proportional path is not limited
below the 32-bit format, because a limit there would clip normal tracking at
``BLT`` = 1e-3 and Es/N0 = 5 dB, and the interpolator clamps ``STEP + corr``
to ``[1, 4)``. A new ``TPULL`` that is smaller than ``|INTEG|`` takes effect
at the update of the symbol that applies it, so ``corr`` of that symbol can
still contain the old integrator value.

Gain setting
~~~~~~~~~~~~

The loop is a second-order loop in which the correction acts on two
interpolant periods per symbol. The slope of ``E[u] * 2^-13`` per input
sample of timing error is ``S' / sps``, where ``sps`` is the number of input
samples per symbol (2 ``STEP``). Because the gains are scaled by ``G / 256``
(``sps / 4``), the programmed gains for loop bandwidth ``BLT`` (normalized to
the symbol rate) and damping ``zeta`` are those of 4 samples per symbol at
every ratio:

``theta = BLT / (zeta + 1 / (4 zeta))``

``Kp = 8 zeta theta / (S' (1 + 2 zeta theta + theta^2))``

``Ki = 8 theta^2 / (S' (1 + 2 zeta theta + theta^2))``

with ``S' = S * (A / A_NOM)^(1 + mu)``, where ``A`` is the actual amplitude
of a unit-energy constellation after the matched filter of the same set and
``S`` is the slope per symbol at ``A_NOM``. The rounding of ``G`` changes the
gains by at most 0.4%, at ``STEP`` = 1.0. Under mu = -1 the slope does not
depend on the level as long as the samples stay above the clamp. ``S``
depends on mu, the roll-off and, for the modified detectors, the
constellation:

.. list-table::
   :header-rows: 1
   :widths: 12 28 15 15 15 15

   * - mu
     - Constellation
     - 0.05
     - 0.10
     - 0.20
     - 0.35
   * - 1
     - every one
     - 0.138
     - 0.305
     - 0.630
     - 1.081
   * - 0
     - QPSK, 8-PSK
     - 0.34
     - 0.36
     - 0.40
     - 0.46
   * - 0
     - 16-APSK
     - 0.22
     - 0.24
     - 0.30
     - 0.37
   * - 0
     - BPSK
     - 0.64
     - 0.64
     - 0.64
     - 0.65
   * - -1
     - QPSK, 8-PSK, 16-APSK
     - 0.32
     - 0.32
     - 0.32
     - 0.33
   * - -1
     - BPSK
     - 0.61
     - 0.60
     - 0.56
     - 0.52

The values for mu = 0 and -1 include the extra detector shifts and come from
the mean of ``u`` over random noise-free symbols at timing offsets of
+-0.01 symbol, so their last digit is uncertain. Over ``BLT`` from 1e-4 to
1e-2 and ``zeta`` = 0.707, ``Kp`` lies between 4.9e-4 and 0.38 (``KP_SHIFT``
1 to 10) and ``Ki`` between 6.6e-8 and 5.1e-3 (``KI_SHIFT`` 7 to 23), with the
mantissa chosen in ``[128, 255]``. Quantization of the integrator adds no
measurable jitter in this range, because even the smallest ``inc`` per unit
of ``u``, at 2.2 samples per symbol, is more than a thousand ``INTEG``
steps.

The reset value of ``TLOOP`` is ``0x8FC3058F`` (``KP_MANT`` 143, ``KP_SHIFT`` 5,
``KI_MANT`` 195, ``KI_SHIFT`` 15, ``HOP_EN`` 1), which gives ``BLT`` = 1e-3 and ``zeta`` =
0.707 for the reset configuration (mu = 1, roll-off 0.10) at every ratio.
With QPSK the same value gives a bandwidth about 18% higher under mu = 0 and
about 5% higher under mu = -1.

Timing lock
~~~~~~~~~~~

The lock detector measures how far the power of the on-time interpolants
spreads around its mean. With correct timing a PSK symbol has constant
power and only noise spreads it. A timing error adds intersymbol
interference, which spreads the power further, up to the spread of a
Gaussian signal at half a symbol off. The normalized mean deviation
``E|p - E[p]| / E[p]`` of the on-time power ``p`` has almost the same value
for every roll-off, because the interference power at a given timing error
changes little with the roll-off. The detector uses
the interpolants themselves, not ``n(x)``, and does not use the mid
interpolants. ``ON``, ``OFF`` and ``AVG`` are the ``TLOCK`` fields.

.. list-table::
   :header-rows: 1
   :widths: 14 70 16

   * - Value
     - Definition
     - Width
   * - ``vp``
     - ``floor((x_i^2 + x_q^2) / 2^16)``
     - 16, unsigned
   * - ``m``
     - ``min(floor(SP / 2^AVG), 2^17 - 1)``
     - 17, unsigned
   * - ``dev``
     - ``min(|vp - m|, 65535)``
     - 16, unsigned
   * - ``SP'``
     - ``SP - floor(SP / 2^AVG) + vp``
     - 31, unsigned
   * - ``SA'``
     - ``SA - floor(SA / 2^AVG) + dev``
     - 31, unsigned
   * - ``AGE'``
     - ``min(AGE + 1, 65535)``
     - 16, unsigned
   * - ``powered``
     - ``SP' >= 2^(AVG + 3)``
     - 1
   * - ``rise``
     - ``AGE' >= 2^AVG``, ``powered`` and ``SA' <= floor(ON * SP' / 2^8)``
     - 1
   * - ``fall``
     - not ``powered``, or ``SA' > floor(OFF * SP' / 2^8)``
     - 1
   * - ``LOCK'``
     - ``rise`` if ``LOCK`` is 0, else ``not fall``
     - 1

``m`` is the mean power before this symbol, so it is 0 on the first symbol
and approaches the mean over about ``2^AVG`` symbols. ``SA' / SP'`` is then
the normalized mean deviation, averaged over about ``2^(AVG+1)`` symbols, and
``rise`` and ``fall`` compare it with ``ON`` and ``OFF`` in units of
``2^-8``. A low value means good timing, so ``ON`` must be below ``OFF`` for
hysteresis. Lock cannot be declared before ``2^AVG`` symbols have been
averaged. ``powered`` asks for a mean ``vp`` of about 8 or more (an on-time
magnitude of about ``A_NOM / 11``), because a carrier without signal has
``SA' = SP' = 0`` and would otherwise pass the threshold test. The
normalized mean deviation has these values for QPSK and 8-PSK at the
timing error ``tau`` in symbols, from a simulation of random symbols with
raised cosine pulses (roll-off 0.05 to 0.35, spread below 0.02):

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Es/N0
     - ``tau`` = 0
     - 0.1
     - 0.2
     - 0.3
     - 0.5
   * - 5 dB
     - 0.51
     - 0.53
     - 0.57
     - 0.63
     - 0.69
   * - 7 dB
     - 0.44
     - 0.46
     - 0.52
     - 0.59
     - 0.68
   * - 10 dB
     - 0.33
     - 0.37
     - 0.46
     - 0.56
     - 0.66

A carrier with noise only gives ``2 / e`` = 0.74. For 16-APSK the rings add
their own spread, and the value with correct timing is about 0.49 at 10 dB
and 0.45 at 13 dB. The per-symbol deviation has a standard deviation of
about 0.35 of the mean power, so the average has a standard deviation of
about ``0.35 / 2^((AVG+1)/2)``.

The reset value of ``TLOCK`` is ``0x000A807A`` (``ON`` = 122, ``OFF`` = 128,
``AVG`` = 10), a threshold of 0.477 to lock and 0.500 to lose lock. At 7 dB
``ON`` lies about 5 standard deviations (0.0077) above the value at correct
timing, lock needs the timing error to be below about 0.14 symbol and is
lost when it grows beyond about 0.17 symbol. Lock can be declared from 1,024
symbols on, and in practice after about 2,500, when ``m`` has settled.
Below 7 dB, or for 16-APSK below 10 dB, ``ON`` and ``OFF`` must be raised,
for example to ``0x000A998C`` (``ON`` = 140, ``OFF`` = 153) at 5 dB.

Note that the detector cannot separate a timing error of 0.1 symbol from
correct timing, because the statistic rises with the square of the error.
With mu = 1 at roll-off 0.1 the loop itself wanders to about 0.1 symbol for
tens of symbols at ``BLT`` = 1e-3, and lock stays set through these
excursions, so mu = -1 should be programmed at small roll-off, as for the
implementation loss.

Half-symbol hop
~~~~~~~~~~~~~~~

At small roll-off the S-curve of every detector is flat near half a symbol
of timing error, and a loop that starts there can hang for thousands of
symbols. While ``LOCK`` is 0 the detector therefore compares how far the
power of the on-time and of the mid interpolants spreads over windows of
256 symbols. Near half a symbol off, the mid interpolants lie close to the
symbol centres and spread less than the on-time ones, and the timing is
then moved by about half a symbol. The spread is used rather than the mean
power, because the mean power of mid interpolants at correct timing is only
about 5% below that of on-time ones at roll-off 0.1.

With ``m`` the mid interpolant held in ``MID`` and ``vp`` from Timing lock,
every on-time interpolant computes:

.. list-table::
   :header-rows: 1
   :widths: 14 70 16

   * - Value
     - Definition
     - Width
   * - ``vm``
     - ``floor((m_i^2 + m_q^2) / 2^16)``
     - 16, unsigned
   * - ``don``
     - ``min(|vp - HREF|, 65535)``
     - 16, unsigned
   * - ``dmid``
     - ``min(|vm - HREF|, 65535)``
     - 16, unsigned
   * - ``sum``
     - ``HSUM + vp``
     - 24, unsigned
   * - ``diff``
     - ``HDIF + don - dmid``
     - 25
   * - ``HPOS'``
     - ``(HPOS + 1) mod 256``
     - 8, unsigned
   * - ``end``
     - ``HPOS' = 0``
     - 1
   * - ``hop``
     - ``end``, ``HOP_EN`` = 1, ``LOCK`` = 0, ``HREF >= 8`` and ``diff >
       HREF * 2^4``
     - 1
   * - ``HREF'``
     - ``floor(sum / 2^8)`` if ``end``, else ``HREF``
     - 16, unsigned
   * - ``HSUM'``, ``HDIF'``
     - 0 and 0 if ``end``, else ``sum`` and ``diff``
     - 24, 25
   * - ``HOP'``
     - 7 if ``hop``, else ``max(HOP - 1, 0)``
     - 3, unsigned
   * - ``h``
     - ``hop`` or ``HOP > 0``
     - 1

``HOP_EN`` is ``TLOOP[31]`` of the active configuration, and its reset value
is 1. It must be cleared for a measurement with a frozen loop, because a
carrier held at a large timing offset will hop. With ``HOP_EN`` = 0 the hop
state is still updated but ``hop`` stays 0. ``LOCK`` is the lock of the
carrier before this symbol, and 0 on the first symbol. Every hop state is at
its value on first for the first symbol, where ``m`` is also 0. The first
window therefore only forms ``HREF``, and the first decision falls on symbol
512. ``hop`` asks for the spread difference, normalized to the mean power of
the window before, to exceed 1/16. ``HREF >= 8`` keeps a carrier without
signal from hopping.

A hop sets ``h`` for the deciding symbol and the seven following ones.
Each of these eight corrections carries ``G * 2^19``, which is ``STEP / 16``
to within the rounding of ``G``. A correction stays in use for about two
interpolant periods, so the eight corrections delay the timing by about
``15 / 16 * STEP`` input samples, close to half a symbol. The step passes
through the interpolator like any other correction and is clamped with it
to ``1.0 <= W < 4.0``. A hop therefore never produces more than one
interpolant per input sample, and ``mu`` stays in ``[0, 1)``. At ``STEP``
above 3.76 the clamp shortens the hop. ``INTEG`` does not see ``h``. The
hop is complete eight symbols into the next window, so the next decision
sees almost only the new timing.

A trace of the hop state in a model written from this section, run on the
stream of ``tgt-carrier-loss``, gave these values of the normalized
difference ``diff / (256 * HREF)`` for the 14.25 dB carrier at 4.0 samples
per symbol, which starts at -0.44 symbol: +0.40 in the second window, and
between -0.32 and -0.48 in every window at correct timing. The carrier
hopped at symbol 512 and had timing lock from about symbol 1,500.

Outputs and timing
~~~~~~~~~~~~~~~~~~

For an on-time interpolant with ``itp_valid`` in cycle ``e``:

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Output
     - Cycle
     - Value
   * - ``ted_applied_valid``, ``ted_applied_slot``
     - ``e + 1``
     - ``itp_apply``, the carrier
   * - ``ted_valid``, ``ted_slot``, ``ted_first``, ``ted_apply``
     - ``e + 12``
     - The symbol token. ``ted_first`` marks the first symbol
   * - ``ted_i``, ``ted_q``
     - ``e + 12``
     - ``x_k`` unchanged
   * - ``ted_tlock``
     - ``e + 12``
     - ``LOCK'``
   * - ``ted_lock[c]``
     - from ``e + 12``
     - ``LOCK'``
   * - ``ted_corr_valid``, ``ted_corr_slot``, ``ted_corr_value``
     - ``e + 30``
     - ``corr``
   * - ``ted_corr_target``
     - ``e + 30``
     - ``itp_scnt + L_T`` modulo 256, ``L_T = ceil(48 / N)``

Every on-time interpolant produces exactly one correction and one symbol
token, the first symbol included (its correction is 0). A mid interpolant
produces neither. On-time interpolants of one carrier must be at least ``2N``
cycles apart, which the interpolator guarantees because ``W`` is at least
1.0.

Storage
~~~~~~~

Stage ``sK`` of an on-time interpolant with ``itp_valid`` in cycle ``e`` is
cycle ``e + 1 + K``. Each stored word sits in its own ``pzl_ram_1r1w`` array
with a single writer. The words are written at different stages, so they
cannot share an array. Every read is issued one cycle before the stage that uses the data, with the
slot of the stage before, and no read needs a bypass.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 18 18 22

   * - Array
     - Fields
     - Bits
     - Read issued
     - Written
     - Spacing
   * - ``u_mid_ram``
     - ``MID``
     - 32
     - s0, on-time
     - s0, mid
     - at least ``N``
   * - ``u_lock_ram``
     - ``SP``, ``SA``, ``AGE`` and the hop state
     - 154
     - s3
     - s7
     - 4 of ``2N - 2``
   * - ``u_prev_ram``
     - ``PREV``
     - 32
     - s20
     - s21
     - 1 of ``2N - 2``
   * - ``u_integ_ram``
     - ``INTEG``
     - 30
     - s27
     - s30
     - 3 of ``2N - 2``
   * - ``u_config_ram``
     - ``CONFIG``
     - 63
     - s-2
     - s-1
     - see Configuration

The spacing column gives the cycles from the read to the write of one token
against the budget. ``pzl_ted_rmw_checker`` asserts for each array that the
write of a carrier's word lands before the next read of that word is issued.
``u_lock_ram`` of the large build (32 x 154 bits) is built from tiles. Every
other array stays below 4,096 bits in both builds (``u_config_ram`` is 8 x
63 and 32 x 63 bits) and is therefore built as gated flop rows. Stage
``s-1`` is the cycle of ``itp_valid``. ``u_config_ram`` is written there and
read one cycle earlier, and ``pzl_cfg_load`` never writes the row that is
read in the same cycle. ``pzl_ted_config_checker`` asserts this, and
``pzl_ted_owed_checker`` asserts that no owed row is left when the commit of
its carrier stops pending.

``PREV`` has a valid bit per carrier in flops. Reset and ``itp_first`` at s0
clear it, and the write at s21 sets it. While it is clear, ``PREV`` reads as 0.
A first symbol never uses ``PREV``, so the bit only matters for a carrier
whose first symbol after reset carries no ``first``.

The following per-carrier values are flop rows:

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Value
     - Bits
     - Reason
   * - ``LOCK``
     - 1
     - Read back as ``ted_lock`` in parallel
   * - Valid bit of ``PREV``
     - 1
     - Reset clears every row at once
   * - First on mid
     - 1
     - A direct apply clears several rows at once
   * - Owed load
     - 1
     - Set by direct apply for several carriers at once, in ``pzl_cfg_load``

The gains, ``TPULL`` and ``G`` (60 bits) are carried from the entry register
through the normalizer stages to s24, where the loop filter forms ``kp`` and
``ki`` for its s25 register. ``HOP_EN`` is carried with the token to the
hop decision at s7.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Register
     - Reset
     - Fields
   * - ``TLOOP``
     - ``0x8FC3058F``
     - ``KP_MANT``, ``KP_SHIFT``, ``KI_MANT``, ``KI_SHIFT`` as above, and
       ``HOP_EN`` in bit 31
   * - ``TLOCK``
     - ``0x000A807A``
     - ``ON``, ``OFF`` in ``2^-8``, ``AVG`` averaging shift 0 to 15
   * - ``RHO_MIN``
     - ``0x00000400``
     - ``[15:0]`` clamp of ``|x|^2`` for mu = -1, in units of ``2^12``
       LSB^2 of Q1.15, so the reset value is ``A_NOM^2 / 16``

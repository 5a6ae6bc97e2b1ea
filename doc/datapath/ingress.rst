pzl_ingress
-----------

The ingress keeps the slot counter, decides for every cycle which carrier the
slot belongs to and whether it yields a token, and scales the sample of every
token by the carrier's AGC gain. The token is presented to the matched filter
in cycle ``s + 4``.

Per-carrier storage
~~~~~~~~~~~~~~~~~~~

The sample count and the armed target are held in two arrays behind
``pzl_ram_1r1w``, split by writer. The other fields stay in flops for the
reasons given in the table. Both arrays are read in the arrival cycle ``s``
with the slot the ingress has adopted in that cycle, not with a predicted
slot, because the slot of the next cycle is not known across a resync or
before the first alignment. Read data is used in cycle ``s + 1``.

.. list-table::
   :header-rows: 1
   :widths: 22 10 16 52

   * - Field
     - Bits
     - Storage
     - Write and read
   * - Sample count
     - 8
     - array ``u_count``
     - Read in cycle ``s`` for an enabled carrier, written by the token at the
       end of cycle ``s + 2``
   * - Armed target
     - 8
     - array ``u_target``
     - Written by ``itp_mark_*`` at the end of the mark's cycle, read in
       cycle ``s`` for an enabled carrier
   * - Started flag
     - 1
     - flop
     - Valid bit of the count. While clear the count reads as 0
   * - Armed flag
     - 1
     - flop
     - Valid bit of the target. While clear no target matches
   * - Active enable
     - 1
     - flop
     - Read in parallel by ``pzl_ctx`` (``ing_active_enable``)
   * - AGC gain
     - 16
     - flop
     - Read back over APB (``ing_agc_gain``). Read in cycle ``s + 1`` and
       written at the end of cycle ``s + 7``

Tokens of one carrier are at least ``N`` cycles apart, also across a resync,
which stops the slot counter for ``N`` cycles. The count is therefore written
back ``N - 2`` cycles or more before the carrier's next read, and needs no
bypass. A mark can arrive in the very cycle in which its carrier's target is
read, and the array cannot return a word written in the read's own cycle. In
that cycle the target read is suppressed, which also keeps the array free of
a same-row read and write, and the mark's target is taken from a register
in cycle ``s + 1`` instead. The array contents before the first write never
reach an output, because the started and armed flags are reset.

Slot handling
~~~~~~~~~~~~~

In cycle ``s`` the ingress is in one of three conditions.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Condition
     - Behaviour in cycle ``s``
   * - Stopped
     - ``ctx_resync`` is high, or the cycle is one of the ``N - 1`` cycles
       that follow it. No slot is processed and nothing is counted
   * - Unaligned
     - The slot is processed only if ``s_axis_tvalid`` is high and
       ``ctx_align_hold`` is low. The slot is then ``s_axis_tuser``, the
       counter is aligned from the next cycle on, and the next slot is
       ``tuser + 1`` modulo ``N``
   * - Aligned
     - The slot is the counter value, which advances by one modulo ``N`` in
       every cycle

A resync request in an aligned or unaligned cycle clears the alignment and
restarts the stop. Alignment is lost only by reset or resync.

A processed slot belongs to carrier ``c`` = slot. The carrier's active enable
is read in cycle ``s``, so a direct apply in cycle ``u`` acts on samples
accepted in cycle ``u + 1`` and later. The slot is then classified:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Input
     - Token sample
     - Gain update
     - Event in cycle ``s + 2``
   * - ``tvalid`` high, ``tuser`` equal to the slot
     - ``tdata``
     - yes
     - none
   * - ``tvalid`` low
     - zero
     - no
     - ``ing_gap_valid``, ``ing_gap_slot`` = ``c``
   * - ``tvalid`` high, ``tuser`` different
     - zero
     - no
     - ``ing_slot_error``

A carrier whose active enable is low produces no token, no gap event and no
count. ``ing_slot_error`` is raised for a slot error of any processed slot,
whether or not its carrier is enabled. The samples of a stopped or unaligned
cycle that is not processed are dropped without any event.

Status outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value
   * - ``ing_tready``
     - Flop, cleared by reset and set at the first clock edge after the
       internal reset is released
   * - ``ing_aligned``
     - The alignment flop. It is set at the end of the cycle in which a
       sample aligns the counter and cleared at the end of a cycle with
       ``ctx_resync`` high
   * - ``ing_resync_busy``
     - High in the cycle of ``ctx_resync`` and from then until the end of
       the cycle in which the counter aligns again
   * - ``ing_idle``
     - High in the ``N - 1`` stopped cycles that follow a ``ctx_resync``
       cycle, and in every unaligned cycle without an accepted sample. It
       is low in every cycle in which a slot is processed, and so in a
       ``ctx_resync`` cycle that finds the counter aligned. It does not
       depend on ``ctx_align_hold``, so an unaligned cycle that is held
       with a sample present reads as not idle

Sample count, first and apply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each carrier has an active enable, a started flag, an 8-bit sample count and
an armed mark target, all cleared by reset. For a processed slot of an enabled
carrier the token count is 0 and ``ing_first`` is high if the started flag is
clear, and otherwise the stored count. The started flag is then set and the
stored count becomes the token count plus one, modulo 256. Gaps and slot
errors are counted like samples.

``itp_mark_valid`` arms the target ``itp_mark_target`` for
``itp_mark_slot`` at the end of its cycle, so a mark in cycle ``s`` already
applies to the sample of cycle ``s``. When a processed slot of an enabled carrier has a token
count equal to its armed target, the ingress loads the carrier's active enable
from ``CFG.ENABLE`` of ``ctx_shadow_cfg``, clears the armed flag and raises
``ing_applied_valid`` with ``ing_applied_slot`` in cycle ``s + 2``. If the
loaded enable is high, the sample yields a token with ``ing_apply`` high. If
it is low (a disable), the sample yields no token and no gap event, and the
started flag is cleared.

A direct apply (``ctx_direct_apply[c]``) loads the active enable from the
shadow at the end of its cycle and clears the armed flag. A load with enable
low also clears the started flag, so the next enable starts the carrier with
count 0 and ``ing_first``. A direct apply that leaves an enabled carrier
enabled keeps its count and started flag.

AGC
~~~

The gain of carrier ``c`` is a 16-bit piecewise-logarithmic code ``G`` with
exponent ``E = G[15:12]`` and fraction ``F = G[11:0]``, standing for

``g = (4096 + F) * 2^(E - 20)``

which covers 2^-8 to just under 2^8. The code 0x8000 is 1.0, and one code step
is close to 1/4096 of an octave, so the gain loop behaves the same at every
level. ``ing_agc_gain[16c +: 16]`` (``AGC_GAIN``) returns ``G``, which is 0
after reset.

The token uses ``G' = 0x8000`` when ``ing_first`` is high and the stored
``G`` otherwise. With ``x`` the 12-bit sample (zero for a gap or slot error)
the output of each rail is

``y = sat_12(floor((x * (4096 + F) + 2^(19 - E)) / 2^(20 - E)))``

that is, ``x * g`` rounded half up and saturated to Q1.11, presented on
``ing_i`` and ``ing_q``.

The gain is then updated from the fields of the ``AGC`` register that were in
effect in cycle ``s``.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``REF``
     - ``[12:0]``
     - Target mean of ``|y_i| + |y_q|``, unsigned, in Q1.11 LSBs
   * - ``RATE``
     - ``[19:16]``
     - Loop shift, 0 to 15
   * - ``FREEZE``
     - ``[20]``
     - Holds every gain while set

The update is

| ``level = |y_i| + |y_q|``
| ``step = floor((REF - level) / 2^RATE)``
| ``G_new = min(max(G' + step, 0), 65535)``

and ``G_new`` is stored when the sample was a real sample (``tvalid`` high,
``tuser`` equal to the slot) and ``FREEZE`` is clear. For a gap, a slot error
or a frozen loop ``G'`` is stored instead, so the gain holds. A first token
that is a gap therefore stores 1.0. The gain is written at the end of cycle
``s + 7``, before the carrier's next sample can be accepted.

Because ``G`` is logarithmic, the loop time constant is about
``(4096 + F) * 2^RATE / REF`` samples, 770 to 1,530 samples at the reset
values. The reset value of ``AGC`` is 0x000702AC (``REF`` = 684, ``RATE`` = 7,
``FREEZE`` = 0). ``REF`` = 684 places a unit-energy RRC-shaped QPSK carrier
at a complex rms of about 532 LSBs at the AGC output, which gives the nominal
amplitude stated for the matched filter. For Gaussian noise alone, the same
``REF`` gives an rms of 606 LSBs, and full scale is then 4.8 standard
deviations of one rail.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - ``s``
     - Slot decision, active enable read, count and target reads issued,
       input register
   * - ``s + 1``
     - Count and target from the arrays, started, armed and gain from flops,
       classification, count and apply decision, gain select
   * - ``s + 2``
     - Events on ``ing_gap_*``, ``ing_slot_error`` and ``ing_applied_*``,
       multiply with the rounding term. Enable, started flag, armed flag and
       the count array written at the end of the cycle
   * - ``s + 3``
     - Shift by ``20 - E`` and saturation
   * - ``s + 4``
     - Token on ``ing_*``, absolute values for the level detector
   * - ``s + 5``
     - Level error
   * - ``s + 6``
     - Loop step
   * - ``s + 7``
     - Gain sum and clamp, gain written at the end of the cycle

The datapath registers from cycle ``s + 1`` on load only for a token, so a
disabled carrier's slot leaves them unchanged. Each of the seven stage banks
is clocked through its own ``pzl_clock_gate`` (``u_gate_s1`` to
``u_gate_s7``) and has no enable multiplexer. The gate of the input register
is opened by ``ing_process_s0``, and the gate of every later bank by the
token valid of the stage in front of it. The valid bits, the slot of cycle
``s + 2`` and the event strobes run on ``clk`` with reset.
``pzl_gate_checker`` asserts that a valid bit never rises after an edge at
which the gate of its bank was closed.

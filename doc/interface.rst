Pozzallo-DEMOD interface specification
======================================

Pozzallo-DEMOD demodulates up to ``NUM_CARRIERS`` continuous M-PSK and 16-APSK
carriers that share one time-division multiplexed input. Each carrier is
matched filtered, resampled to two interpolants per symbol by a timing loop
with a modified Gardner detector, derotated by a carrier loop and demapped to
6-bit max-log LLRs. This document specifies everything seen at the ports and
registers. The exact arithmetic of each unit is specified in
:doc:`datapath`, and together the two documents are the reference for the
bit-exact model.

Two builds are shipped. The large build has ``NUM_CARRIERS`` = 32 and the
small build 8. Elaboration fails for fewer than 8 carriers or for a count
that is not a power of two. ``S`` below denotes ``log2(NUM_CARRIERS)``.

Clock and reset
---------------

There is one clock, ``clk``, and one asynchronous active-low reset, ``rst_n``.
The assertion of ``rst_n`` resets the block at once. Its release is
synchronized. When ``rst_n`` is first high at the rising edge that ends cycle
``c``, the internal reset ends with cycle ``c + 1``. ``pready`` is high from
cycle ``c + 2``, unless an accepted ``RING`` write holds it low, and
``s_axis_tready`` from cycle ``c + 3``. While the internal reset is asserted:

* ``s_axis_tready``, ``pready``, ``m_axis_tvalid`` and ``irq`` are low,
* a sample presented on ``s_axis`` is not accepted and is neither a gap nor a
  slot error,
* an APB access stays in its access phase and completes after reset, as an
  access that starts in the first cycle after reset does.

An access waiting in its access phase completes in cycle ``c + 2``, or 24
cycles later if it is an accepted ``RING`` write. Samples presented before
``s_axis_tready`` rises are not accepted.

Reset sets every register to its reset value, empties the output FIFOs,
clears every counter and sequence number, disables every carrier and leaves
the slot counter unaligned. It does not clear the matched filter history or
the output FIFO storage, and no output depends on their contents, because a
carrier's first token after enable masks its history.

A cycle is named by the rising edge that ends it. A sample is *accepted* in
cycle ``s`` when ``s_axis_tvalid`` and ``s_axis_tready`` are high in that
cycle. An APB access *completes* in cycle ``t`` when ``psel``, ``penable`` and
``pready`` are high in that cycle, and its effect on registers is visible to
every unit from cycle ``t + 1``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Clock, 425 MHz
   * - ``rst_n``
     - in
     - Asynchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - Input sample valid
   * - ``s_axis_tready``
     - out
     - High from the second cycle after the internal reset ends
   * - ``s_axis_tdata[23:0]``
     - in
     - I in ``[11:0]``, Q in ``[23:12]``, each two's complement with full
       scale at +-2048
   * - ``s_axis_tuser[S-1:0]``
     - in
     - Carrier slot of the sample
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - APB4 control
   * - ``paddr[15:0]``
     - in
     - Byte address. Bits ``[1:0]`` are ignored
   * - ``pwdata[31:0]``, ``pstrb[3:0]``
     - in
     - Write data and byte strobes
   * - ``pprot[2:0]``
     - in
     - Ignored
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     - Read data, ready and error, valid in the completing cycle
   * - ``m_axis_tvalid``
     - out
     - Output beat valid
   * - ``m_axis_tready``
     - in
     - Output backpressure
   * - ``m_axis_tdata[63:0]``
     - out
     - One symbol, layout in `Output beat`_
   * - ``irq``
     - out
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero

Input stream
------------

The input carries one slot per cycle in fixed order 0, 1, ... ``N - 1``, 0,
... The slot counter is authoritative. After reset, and after a resync, the
counter is unaligned and the block accepts samples without processing them
until the first sample with ``s_axis_tvalid`` high. That sample's ``tuser``
becomes the counter value for its cycle, and the sample is processed. From
then on the counter advances by one every cycle, modulo ``N``, whether or not
a sample is present.

For every cycle with an aligned counter, the slot's carrier is handled as
follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Result
   * - carrier disabled
     - No token. Nothing is counted
   * - ``tvalid`` high, ``tuser`` equal to the counter
     - The sample is processed
   * - ``tvalid`` low
     - Gap. A zero sample is processed, the AGC gain holds, and the carrier's
       ``GAPS`` counter and ``IRQ_STATUS.GAP`` are incremented and set
   * - ``tvalid`` high, ``tuser`` differs
     - Slot error. ``SLOT_ERRORS`` is incremented and ``IRQ_STATUS.SLOT_ERROR``
       is set whether or not the slot's carrier is enabled. For an enabled
       carrier a zero sample is processed and the AGC gain holds. The gap
       counter is not incremented

A resync is requested by writing 1 to ``CTRL.RESYNC``. From the cycle after
the write completes, the ingress stops and processes no slot for ``N`` cycles,
then waits, unaligned, for the next sample with ``tvalid`` high, which it
adopts as after reset. ``STATUS.RESYNC`` reads 1 from the write until the
counter is aligned again. Samples that arrive during the stop are discarded
without being counted. A resync never changes a carrier's sample count, so
every latency that is stated in samples or symbols holds across it.

Output beat
-----------

Every symbol is one beat. Each carrier's FIFO holds 16 symbols, and up to
three more symbols of any carriers wait in the egress queue in front of the
port. Beats are stable while ``m_axis_tvalid`` is high and ``m_axis_tready``
low.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - ``[5:0]``
     - ``LLR0``
     - LLR of label bit b0, two's complement, positive favours 0
   * - ``[11:6]``
     - ``LLR1``
     - LLR of b1, zero for BPSK
   * - ``[17:12]``
     - ``LLR2``
     - LLR of b2, zero for BPSK and QPSK
   * - ``[23:18]``
     - ``LLR3``
     - LLR of b3, zero except for 16-APSK
   * - ``[27:24]``
     - ``HARD``
     - Hard decision, bit ``i`` is label bit b\ ``i``, unused bits zero
   * - ``[29:28]``
     - ``MOD``
     - Modulation the symbol was demapped with
   * - ``[30]``
     - ``TLOCK``
     - Timing lock of the carrier at this symbol
   * - ``[31]``
     - ``CLOCK``
     - Carrier lock of the carrier at this symbol
   * - ``[47:32]``
     - ``SEQ``
     - Sequence number
   * - ``[48]``
     - ``DROP``
     - One or more symbols of this carrier were dropped before this one
   * - ``[55:49]``
     - reserved
     - Zero
   * - ``[60:56]``
     - ``CARRIER``
     - Carrier index
   * - ``[63:61]``
     - reserved
     - Zero

Label bit b0 is the first bit of the symbol label in ETSI EN 302 307-1,
clause 5.4, and the hard decision follows the same mapping.

Sequence numbers, drops and ordering
------------------------------------

Each carrier has a 16-bit sequence counter that is cleared by reset only. It
continues across disable and enable and wraps from 65535 to 0. Every symbol
that reaches the output FIFO write takes the next sequence number, whether it
is stored or dropped. A symbol that finds its carrier's FIFO full is dropped,
the carrier's ``DROPS`` counter is incremented, ``IRQ_STATUS.DROP`` is set,
and the next stored symbol of that carrier carries ``DROP`` = 1. A sink
therefore sees the sequence number rise by one between consecutive beats of a
carrier, except after a drop, where ``DROP`` is set and the difference is the
number of dropped symbols plus one. Input is never stalled.

The difference of two beats' ``SEQ`` is taken modulo 65,536, so it gives the
number of symbols dropped between two stored symbols of a carrier exactly
for up to 65,535 drops. With ``DROP`` set, a difference ``d`` means
``(d - 1) mod 65536`` dropped symbols, and ``d`` = 0 (the same ``SEQ`` as the
previous beat) means 65,535. After 65,536 or more drops between two stored
symbols the sink sees only their number modulo 65,536, for example a
difference of 1 with ``DROP`` set after exactly 65,536 drops. The carrier's
``DROPS`` counter counts every drop independently of ``SEQ`` and saturates
at 65,535.

The content of every symbol depends only on its own carrier's input and
configuration. The order of beats of one carrier is the order of its
symbols. The interleaving of carriers at the output is round-robin over the
non-empty FIFOs and is otherwise free. Without backpressure no symbol is
ever dropped. Under sustained backpressure, which symbols are dropped depends
on the sink and on the shared arbitration, so it also depends on the other
carriers.

Configuration and commit
------------------------

Per-carrier fields are written to shadow registers and take effect when
software writes 1 to the carrier's bit in ``COMMIT``. The commit is then
pending until every unit has applied it, and ``COMMIT`` reads back the
pending bits. While a carrier's commit is pending, a write to any of its
shadow registers is refused with ``PSLVERR`` and has no effect, and a further
1 in ``COMMIT`` for it is ignored. Global registers take effect for every
carrier in the cycle after the write completes.

A carrier is *idle* when it is disabled and its last token has left the
pipeline, which is ``DRAIN`` = 192 cycles after the cycle in which the sample
that applied the disable was accepted. The pipeline is *empty* when for
``DRAIN`` cycles the slot counter has been stopped by a resync or unaligned
without an accepted sample. The count starts in the first cycle after the
internal reset ends, and a resync counts from the second cycle after its
``CTRL`` write completes.

The commit of carrier ``c`` completes in one of two ways.

* Direct apply. Applies when carrier ``c`` is idle, or when the pipeline is
  empty. Every pending commit that qualifies applies in the first cycle ``u``
  at or after ``t + 2`` in which it qualifies, where ``t`` is the cycle in
  which the commit write completed. Every sample accepted in cycle ``u + 1``
  or later is processed with the new configuration. ``COMMIT`` reads 0 for the
  carrier from cycle ``u + 1 + 2N``, and shadow writes to the carrier are
  refused until then. The slot counter does not align in cycles
  ``u`` to ``u + 2``, so when the pipeline was empty no sample is accepted
  before the new configuration is in place. For a carrier that was idle when
  the commit was written, the bound is therefore ``u = t + 2``, and for a
  carrier that was draining it is ``t + 2 + DRAIN``.
* Marked apply. Applies to an enabled carrier while samples flow. Let ``n``
  be the carrier's first sample that produces an on-time interpolant and was
  accepted in cycle ``t + 1 - MARK_LEAD`` or later, with ``MARK_LEAD`` = 16.
  That interpolant's symbol is the first symbol processed with the new
  configuration by the interpolator, detector, carrier loop, demapper and
  output. The ingress and matched filter use the new configuration from the
  carrier's sample ``n + K_A``, with ``K_A`` = 3 in the small build and 1 in the
  large build. The interpolator's NCO update at sample ``n`` itself uses the
  new nominal step.

Enabling a disabled carrier is always a direct apply. Its first sample after
the apply starts the carrier from its initial state in every unit. A disable
is a marked apply: the marked symbol is the carrier's last symbol, the
interpolator produces nothing for the carrier after it, and the ingress stops
producing tokens from sample ``n + K_A``. The marked symbol is delivered with
the new values of the other fields. A commit to a disabled carrier that leaves
it disabled is a direct apply and only stores the fields.

A marked commit clears pending once the marked symbol has been written to
the output FIFO and the ingress has reached sample ``n + K_A``. A disable
completes through a direct apply once the carrier is idle, so it reads pending
until ``2N`` cycles after that apply.

Coefficient memory
------------------

The matched filter has eight coefficient sets of 21 signed 16-bit words,
``c[0]`` to ``c[20]``, where ``c[20]`` is the centre tap and the 41 taps are
``c[0] .. c[20] .. c[0]``. Reset loads the default table below. A write to a
set that is selected by a carrier that is enabled, or that is not idle, in
its shadow or active configuration is refused with ``PSLVERR``.

.. list-table::
   :header-rows: 1

   * - Set
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Roll-off
     - 0.05
     - 0.10
     - 0.20
     - 0.35
     - 0.05
     - 0.10
     - 0.20
     - 0.35
   * - Samples per symbol
     - 4.0
     - 4.0
     - 4.0
     - 4.0
     - 2.2
     - 2.2
     - 2.2
     - 2.2

The scaling of the taps is given in :doc:`datapath`.

APB access rules
----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Read or write of an unmapped address, including a carrier block above
       ``N - 1`` and an unused coefficient word
     - ``PSLVERR``, read data zero, no effect
   * - Write with ``pstrb`` other than ``4'b1111``
     - ``PSLVERR``, no effect
   * - Write to a read-only register
     - ``PSLVERR``, no effect, except the counters, which a write clears
   * - Shadow write while the carrier's commit is pending
     - ``PSLVERR``, no effect
   * - Coefficient write to a set in use
     - ``PSLVERR``, no effect
   * - Counter clear in the same cycle as an increment
     - The counter reads 1 afterwards. No event is lost
   * - ``IRQ_STATUS`` write-1-to-clear in the same cycle as a new event of
       that bit
     - The bit stays set
   * - ``COMMIT`` write and a pending clear in the same cycle
     - The clear is for the old commit. The new 1 is ignored only if the bit
       read 1 before the write
   * - Reserved bits
     - Read as zero, writes ignored
   * - Access while the ring-ratio unit computes
     - ``pready`` stays low for exactly 24 cycles after an accepted ``RING``
       write enters its access phase, then the write completes. A refused
       ``RING`` write and every other access are zero wait state

Every access that is not stalled completes in its first access-phase cycle.

Registers
---------

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x505A4C44
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - N
     - ``[7:0]`` number of carriers
   * - 0x008
     - ``CTRL``
     - W
     - 0
     - ``[0]`` RESYNC, write 1 to request a resync. Reads 0
   * - 0x00C
     - ``COMMIT``
     - RW
     - 0
     - ``[N-1:0]`` write 1 to commit a carrier, read pending
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` SLOT_ERROR, ``[1]`` DROP, ``[2]`` GAP, ``[3]`` TLOCK_LOSS,
       ``[4]`` CLOCK_LOSS
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x018
     - ``SLOT_ERRORS``
     - RO, write clears
     - 0
     - ``[15:0]`` saturating count of slot errors
   * - 0x01C
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` ALIGNED, ``[1]`` RESYNC in progress
   * - 0x020
     - ``AGC``
     - RW
     - see :doc:`datapath`
     - ``[12:0]`` REF, ``[19:16]`` RATE, ``[20]`` FREEZE
   * - 0x024
     - ``LLR_SCALE``
     - RW
     - see :doc:`datapath`
     - LLR output scale
   * - 0x028
     - ``TLOCK``
     - RW
     - see :doc:`datapath`
     - ``[7:0]`` ON, ``[15:8]`` OFF, ``[19:16]`` AVG
   * - 0x02C
     - ``CLOCK``
     - RW
     - see :doc:`datapath`
     - ``[7:0]`` ON, ``[15:8]`` OFF, ``[19:16]`` AVG
   * - 0x030
     - ``RHO_MIN``
     - RW
     - see :doc:`datapath`
     - Squared-magnitude clamp for mu = -1
   * - 0x034
     - ``EST``
     - RW
     - see :doc:`datapath`
     - ``[3:0]`` SHIFT, ``[7:4]`` FLOOR, ``[23:8]`` M2MIN

``IRQ_STATUS.TLOCK_LOSS`` and ``CLOCK_LOSS`` are set when any enabled
carrier's timing or carrier lock falls from 1 to 0.

Per-carrier registers
~~~~~~~~~~~~~~~~~~~~~

Carrier ``c`` has a block at ``0x100 + 0x40 c``. Shadow registers are read
back as written. Status registers read the state after the last token of the
carrier that has passed the unit concerned.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CFG``
     - shadow
     - 0x00000022
     - ``[0]`` ENABLE, ``[2:1]`` MOD (0 BPSK, 1 QPSK, 2 8-PSK, 3 16-APSK),
       ``[4:3]`` MU (0: mu = 1, 1: mu = 0, 2: mu = -1, 3 acts as 0),
       ``[7:5]`` SET
   * - 0x04
     - ``STEP``
     - shadow
     - 0x80000000
     - Nominal interpolant period in input samples, unsigned Q2.30. Half the
       samples per symbol, 1.1 to 2.0
   * - 0x08
     - ``TLOOP``
     - shadow
     - see :doc:`datapath`
     - ``[7:0]`` KP_MANT, ``[12:8]`` KP_SHIFT, ``[23:16]`` KI_MANT,
       ``[28:24]`` KI_SHIFT, ``[31]`` HOP_EN
   * - 0x0C
     - ``TPULL``
     - shadow
     - 0x00418937
     - ``[23:0]`` timing pull range, Q2.30 step units, 2,000 ppm of 2.0
   * - 0x10
     - ``CLOOP``
     - shadow
     - see :doc:`datapath`
     - ``[7:0]`` KP_MANT, ``[12:8]`` KP_SHIFT, ``[23:16]`` KI_MANT,
       ``[28:24]`` KI_SHIFT
   * - 0x14
     - ``CACQ``
     - shadow
     - see :doc:`datapath`
     - ``[7:0]`` FLL_MANT, ``[12:8]`` FLL_SHIFT, ``[19:16]`` DWELL,
       ``[23:20]`` LOSS
   * - 0x18
     - ``RING``
     - shadow
     - 0x000002DA
     - ``[10:0]`` 16-APSK ring ratio, unsigned Q3.8
   * - 0x20
     - ``CSTATUS``
     - RO
     - 0
     - ``[0]`` TLOCK, ``[1]`` CLOCK, ``[2]`` ENABLED (active), ``[3]``
       ACQUIRING
   * - 0x24
     - ``ESN0``
     - RO
     - 0
     - ``[15:0]`` Es/N0 estimate, linear, unsigned Q8.8
   * - 0x28
     - ``FREQ``
     - RO
     - 0
     - Carrier frequency estimate, signed, in 2^-32 turn per symbol
   * - 0x2C
     - ``GAPS``
     - RO, write clears
     - 0
     - ``[15:0]`` saturating gap count
   * - 0x30
     - ``DROPS``
     - RO, write clears
     - 0
     - ``[15:0]`` saturating drop count
   * - 0x34
     - ``AGC_GAIN``
     - RO
     - 0
     - AGC gain, format in :doc:`datapath`

Coefficient words
~~~~~~~~~~~~~~~~~

Word ``k`` of set ``s`` is at ``0x1000 + 0x80 s + 4 k`` for ``k`` from 0 to
20, bits ``[15:0]``, signed. Reads return the stored value sign-extended.

Latencies and effect points
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Small build
     - Large build
     - Unit
   * - ``MARK_LEAD``
     - 16
     - 16
     - cycles
   * - ``K_A``, ingress and matched filter apply after the mark
     - 3
     - 1
     - samples
   * - ``L_T``, timing correction from the on-time interpolant of sample
       ``n`` used by the NCO update at sample ``n + L_T``
     - 6
     - 2
     - samples
   * - Carrier loop, update from symbol ``k`` used by symbol ``k + 1``
     - 1
     - 1
     - symbols
   * - ``D_E``, estimator scale through symbol ``k`` used by symbol
       ``k + D_E``
     - 1
     - 1
     - symbols
   * - ``DRAIN``
     - 192
     - 192
     - cycles
   * - Direct apply after the commit write, idle carrier
     - 2
     - 2
     - cycles

Every latency in samples or symbols is exact under any input timing,
including gaps and resync. The register header ``sw/pzl_demod_regs.h`` gives
the same offsets and fields for software.

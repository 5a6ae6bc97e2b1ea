Verification
============

Reference model
---------------

The reference model is a bit-exact, transaction-level C++ model of the whole
demodulator. It is written from :doc:`interface`, the fixed timing in
:doc:`microarchitecture` and the unit sections of :doc:`datapath`, and never
from the RTL. The testbench calls it through DPI-C once per clock cycle and
compares every output beat and, when the pipeline is quiet, the register
readback.

The sources are in ``dv/model``. They need only a C++17 compiler and the
standard library.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - Contents
   * - ``pzl_model.h``
     - C interface used by the testbench
   * - ``pzl_model_core.h``
     - Constants, per-carrier state and the ``pzl::Model`` class
   * - ``pzl_model.cpp``
     - Register file, APB rules, commit and direct apply, slot counter,
       event scheduling, FIFO write
   * - ``pzl_model_datapath.cpp``
     - Arithmetic of the ingress, matched filter, interpolator, detector,
       carrier loop and demapper
   * - ``pzl_model_main.cpp``
     - Command-line driver that prints expected beats
   * - ``pzl_model_selftest.cpp``
     - Self-checks against independent computations
   * - ``Makefile``
     - Builds the driver and the self-checks into ``build/model``

Calling sequence
~~~~~~~~~~~~~~~~

Cycle 0 is the first cycle after the internal reset has ended. For every
cycle ``t`` the testbench first reports the APB access that completes in
``t``, if any, and then calls ``pzl_model_cycle`` with the input port of
``t``. An access that is stalled (``RING``, reset) is reported only in the
cycle in which it completes.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Function
     - Use
   * - ``pzl_model_create(n)``
     - New model for ``NUM_CARRIERS`` = ``n``. Returns a null handle for
       fewer than 8 carriers or a count that is not a power of two
   * - ``pzl_model_reset``
     - Every register, counter, sequence number and state to its reset
       value, cycle count to 0
   * - ``pzl_model_apb_write``
     - Write completing in the current cycle. Returns ``PSLVERR``
   * - ``pzl_model_apb_read``
     - Read completing in the current cycle. Returns ``PSLVERR`` and the
       value held during the cycle
   * - ``pzl_model_cycle``
     - ``s_axis_tvalid``, ``s_axis_tdata`` and ``s_axis_tuser`` of the
       current cycle, then advance to the next cycle
   * - ``pzl_model_flush``
     - Publish the beats of every token in flight, computed as if no further
       APB access followed. The model state does not move
   * - ``pzl_model_available``, ``pzl_model_pop``
     - Expected beats of one carrier in order, with ``SEQ`` and ``CARRIER``
       filled and ``DROP`` = 0

``PSLVERR`` and read data are decided from the state at the start of the
cycle, and a write takes effect at the edge that ends it, together with the
events of that cycle. A counter cleared in the cycle of an increment
therefore reads 1, and a write-1-to-clear loses against a new event.

Event timing
~~~~~~~~~~~~

The model keeps no pipeline registers. Each unit processes a token
completely in the cycle in which the token enters it, reading the carrier
state, the active fields and the global registers of that cycle. The entry
cycles are fixed offsets from the cycle ``s`` in which the sample was
accepted.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Cycle
     - Global register read
   * - Ingress, gain and count
     - ``s``
     - ``AGC``
   * - Gap and slot-error events
     - ``s + 2``
     -
   * - Matched filter
     - ``s + 4``
     -
   * - Interpolator, NCO update and mark
     - ``s + 16``
     -
   * - Detector and timing loop
     - ``s + 27``
     - ``TLOCK``
   * - Correction usable by samples at the interpolator from
     - ``s + 57``
     -
   * - Carrier loop
     - ``s + 38``
     - ``CLOCK``
   * - Demapper
     - ``s + 51``
     - ``LLR_SCALE``, ``EST``
   * - FIFO write and sequence number
     - ``s + 104``
     -

Every beat is available from ``pzl_model_pop`` at the end of its FIFO write
cycle, at least three cycles before the design can present it on
``m_axis``, so the testbench needs no flush while a test runs. The flush is
meant for the end of a test. A flush is computed on a copy of the model, and
the real run later produces the same beats and does not queue them again. An
access after the flush can still change a published beat (a commit marks
samples accepted up to 15 cycles before its write, and ``LLR_SCALE`` acts on
tokens up to 51 cycles old). The model then prints the carrier and ``SEQ`` of
the beat on standard error, and the published beat stands.

Because the interpolator runs 16 cycles after acceptance and reads
``COMMIT`` pending in that cycle, a commit marks exactly the symbols that
``MARK_LEAD`` defines, with no look-ahead in the model. The apply reports of
the units are replayed in their documented cycles (ingress ``s + 2``,
matched filter ``s + 5``, interpolator ``s + 16``, detector ``s + 27``,
carrier loop ``s + 39``, demapper ``s + 52``, FIFO ``s + 104``), and pending
clears at the end of the cycle of the last one.

Register readback
~~~~~~~~~~~~~~~~~

The following values are exact in every cycle and can be compared on any
read: the configuration and global registers, ``COMMIT``, ``PSLVERR`` of
every access, ``STATUS``, the coefficient table, ``SLOT_ERRORS``, ``GAPS`` and
the ``SLOT_ERROR`` and ``GAP`` bits of ``IRQ_STATUS``. ``CSTATUS``,
``ESN0``, ``FREQ``, ``AGC_GAIN`` and the lock-loss bits of ``IRQ_STATUS``
hold the state after the last token that the model has processed, which can
differ from the readback flops by a few cycles, so they must be compared only
while no token of the carrier is in flight.

A disable clears pending through the direct apply in the first cycle that is
at least ``DRAIN`` cycles after the acceptance of the sample that applied it,
as :doc:`interface` defines idle. The pipeline counts as empty from cycle 192
after reset if no sample has been accepted.

The model never drops a symbol. ``DROPS`` and ``IRQ_STATUS.DROP`` stay 0 and
every beat has ``DROP`` = 0. A test with backpressure must check drops
against the sequence numbers of the received beats and the ``DROPS``
counter of the design.

Scope
~~~~~

The model follows the current unit sections, including their stated
limits. Every ``CFG.MU`` value uses the identity normalizer. 8-PSK and
16-APSK symbols have zero LLRs and hard bits, their carrier phase advances by
the held frequency only, and their lock votes are -1. ``ctx_shadow_apsk`` is
zero, so ``RING`` is stored and read back but has no effect on the data.
The acquisition state machine and frequency detector are absent, so
``CSTATUS.ACQUIRING`` reads 0 and ``CACQ`` only stores its fields. The
24-cycle ``RING`` stall is a property of the APB port and is left to the
testbench.

Driver
~~~~~~

``pzl_model_main`` runs the model without a simulator and prints one line
per expected beat (carrier, ``SEQ``, beat in hex and the decoded fields).

.. code-block:: sh

   make -C dv/model
   build/model/pzl_model_main --carriers 8 --regs CASE.regs --stream CASE.bin
   build/model/pzl_model_main --carriers 32 --script CASE.txt

With ``--regs`` and ``--stream`` it reads the files written by
``dv/gen/pzl_gen.py``. Each register write completes in its own cycle with
the input idle, the driver then waits until ``COMMIT`` reads 0 and three
more cycles, and then plays the stream one word per cycle (``[31]``
``tvalid``, ``[28:24]`` ``tuser``, ``[23:0]`` ``tdata``, big-endian). A script
holds one command per line, and ``#`` starts a comment.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Command
     - Action
   * - ``write ADDR DATA [STRB]``
     - APB write in the current cycle, ``STRB`` defaults to ``0xF``
   * - ``read ADDR``
     - APB read in the current cycle, printed
   * - ``cycle VALID TDATA TUSER``
     - One input cycle
   * - ``idle COUNT``
     - ``COUNT`` cycles with ``tvalid`` low
   * - ``flush``
     - Complete the tokens in flight
   * - ``reset``
     - Reset the model

Self-checks
~~~~~~~~~~~

``make -C dv/model selftest`` builds and runs the checks below. Each compares
a part of the model with a computation that does not share its code, or with
a rule of :doc:`interface` written out as expected values.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reference
   * - Farrow filter
     - Returns ``x[n-2]`` at ``mu`` = 0, and stays within 1.67 LSB of the
       exact cubic Lagrange interpolant over random samples and ``mu``
   * - Matched filter
     - Every default set sums to 32768 within 4 LSBs, and a constant input
       gives the sum of the taps times the input
   * - Derotation table
     - Sine and cosine within 0.5 LSB of ``32767 sin`` and ``cos`` of
       ``(p + 0.5) / 4096`` turn for all 4096 phases
   * - AGC, square root
     - Code 0x8000 is a gain of exactly one, and ``isqrt`` is checked
       against ``r^2 <= v < (r + 1)^2``
   * - M2M4 estimator
     - ``ESN0`` within 2 % of ``S / N`` for the exact moments of a
       constant-modulus signal in Gaussian noise from 0 to 15 dB
   * - NCO
     - The number of symbols over 5,000 samples equals the count from the
       sum of ``1 / W`` within one, for four steps with the loop gains at 0
   * - QPSK decisions
     - Hard bits and LLR signs of a noiseless point in each quadrant
   * - Marked apply
     - For 40 consecutive commit cycles, the first symbol with the new
       ``MOD`` is the first on-time sample accepted in ``t + 1 - 16`` or
       later, computed from the known on-time sample positions at
       ``STEP`` = 2.0, and pending clears
   * - Flush
     - A run with a flush every 64 cycles gives the same beats as a run
       without
   * - Registers and input
     - Reset values, unmapped addresses, strobes, read-only and counter
       writes, masks, direct apply at ``t + 2``, refused shadow and
       coefficient writes, gap and slot-error counting, write-1-to-clear,
       resync stop and realignment

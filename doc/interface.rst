Dobsonfly-EQ interface specification
====================================

Dobsonfly-EQ is the receive DSP of a 100 Mb/s single-pair automotive Ethernet PHY. It takes one 10-bit ADC
sample per symbol and the local transmit symbol, cancels the echo of the local transmitter, equalizes the
far-end signal, recovers the far-end timing through a 7-bit phase-interpolator code and hands ternary decisions
to the PCS. The line code is PAM3 at 66.67 MBd, full duplex, over up to 15 m of unshielded pair.

Everything in the block runs on one clock, ``clk``, the symbol clock (nominally 15 ns). The APB port is
synchronous to the same clock, so the integrator bridges APB into this domain.

This document is what is seen at the ports and registers. The microarchitecture document and the unit
documents describe how it is built.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 14 6 6 74

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Symbol clock. Rising edge active.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset of the whole block, active low.
   * - ``role_master``
     - in
     - 1
     - 1 for master, 0 for slave. Sampled when training starts or restarts and when manual mode is entered.
   * - ``adc_data``
     - in
     - 10
     - ADC sample, two's complement, one per clock (codes -512 to 511).
   * - ``pi_code``
     - out
     - 7
     - Phase-interpolator code, registered. Changes by at most one step (modulo 128) per clock.
   * - ``tx_symbol``
     - in
     - 2
     - Local transmit symbol, one per clock (encoding below).
   * - ``rx_symbol``
     - out
     - 2
     - Decision, same encoding, while ``rx_valid`` is high. 0 in every cycle with ``rx_valid`` low.
   * - ``rx_valid``
     - out
     - 1
     - ``rx_symbol`` carries a received symbol in this cycle.
   * - ``link_ok``
     - out
     - 1
     - Link-quality flag: the receiver has converged and its MSE is below the quality threshold.
   * - ``paddr``
     - in
     - 12
     - APB3 address (byte address, bits 1:0 ignored).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB3 control.
   * - ``pwdata``
     - in
     - 32
     - APB3 write data.
   * - ``prdata``
     - out
     - 32
     - APB3 read data, valid with ``pready`` in the access phase of a read.
   * - ``pready``
     - out
     - 1
     - APB3 ready. Low while ``rst_n`` is low.
   * - ``pslverr``
     - out
     - 1
     - APB3 error response, valid with ``pready``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Symbol encoding
---------------

.. list-table::
   :header-rows: 1

   * - Code
     - Symbol
   * - ``2'b01``
     - +1
   * - ``2'b00``
     - 0
   * - ``2'b11``
     - -1
   * - ``2'b10``
     - Illegal. On ``tx_symbol`` it is used as 0 and counted (``CNT_ILLEGAL_TX``). Never driven on ``rx_symbol``.

Clocking and the two roles
--------------------------

The role changes what ``pi_code`` moves, never the logic that computes it.

In the master, ``clk`` is the local reference and also times the local transmitter. ``pi_code`` places the
ADC sampling instant inside the symbol period. The link partner is loop-timed, so the received signal is
frequency-locked to ``clk`` and only its phase drifts.

In the slave, the PHY clock generation derives ``clk`` from the phase interpolator, so ``pi_code`` rotates
``clk``, the ADC and the local transmitter together. A one-step change of the code lengthens or shortens one
clock period by T/128, and a far-end frequency offset (up to +/-200 ppm) shows up as a steady ramp of the code.

The contract with the analog front end and the clock generation is:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - Transmit timing
     - ``tx_symbol`` during cycle t is launched by the transmitter at clock edge t+1.
   * - Sampling instant (master)
     - The ADC sample of cycle t is taken ``pi_code``/128 of a UI after edge t, with the value of ``pi_code``
       during cycle t.
   * - Sampling instant (slave)
     - The ADC sample of cycle t is taken at edge t of the rotated clock.
   * - ADC latency
     - The sample taken in cycle t is on ``adc_data`` during cycle t+2, for every code. The AFE must launch
       ``adc_data`` from ``clk`` so that no code puts a data change near the capturing edge.
   * - Code slew
     - ``pi_code`` moves by at most one step per clock outside ``rst_n``, forces and soft reset included. The
       clock generation must follow at one step per clock, so the shortest period is T x 127/128 (14.88 ns).
   * - Reset code
     - ``rst_n`` loads ``pi_code`` = 0 directly. This is the only jump, and the clock generation must absorb it.

A UI wrap is a code step between 127 and 0. In the slave it is an ordinary step and nothing else changes.
In the master it moves the far-end symbol grid by one symbol against ``clk`` (a slip):

* A forward slip (127 to 0) samples the same far-end symbol twice. The block drops the second sample, so the
  receive stream holds for one cycle (a bubble).
* A backward slip (0 to 127) skips one far-end symbol. The block inserts one placeholder symbol (0, with
  ``rx_valid`` high) in its place, so the PCS sees one wrong symbol instead of losing its alignment.

The placeholder goes through a four-entry elastic buffer at the output. A later forward slip drains one entry
instead of making a bubble at ``rx_valid``. Four net backward slips fill the buffer, which counts as a link
loss and starts a retrain. Slips are counted in both directions. The master's echo canceller shifts its taps
by one at every slip and corrects the estimates already in flight, for every code sequence, also when the
code crosses the wrap back and forth within a few clocks. The echo estimate is exact while the taps change only
by the shift. While they adapt, an estimate within 80 cycles of a slip can be off by the change of tap 79
over those cycles. After a force, restart or leak step, the estimate of sample n is off on the symbol at lag
79 or 80 by no more than the changes that such events made to tap 79 and g in cycles n - 160 to n, and it is
exact when none of them changed a coefficient in cycles n - 80 to n (echo canceller document, Master
slips). A wrap hysteresis (``TR_CFG.HYSTERESIS``, 3 codes by default) keeps phase dither around the wrap from
causing repeated slips in the master's half-duplex tracking.

Receive stream
--------------

``rx_symbol`` carries one decision per clock while ``rx_valid`` is high. The latency from ``adc_data`` to
``rx_symbol`` is 12 + p clocks, where p is the FFE main-tap position (``FFE_CFG.MAIN_POS``, 3 by default),
plus one clock per entry held in the elastic buffer. ``rx_valid`` is low in reset, while the sequencer trains
and after a link loss. In manual mode it follows the receive stream. Note that after either reset the first p
decisions of the stream come from the cleared FFE delay line (samples taken in reset count as 0), so in manual
mode software should skip them.

``link_ok`` rises when, in full-duplex tracking, the MSE has stayed below ``QUAL_THRESH`` with the received
signal level at or above ``LEVEL_MIN`` for ``QUAL_TIME``. It falls on a link loss: for ``LOSS_TIME`` the MSE
stays above ``LOSS_THRESH`` or the received signal level stays below ``LEVEL_MIN``. On a loss the block also
drops ``rx_valid``, freezes adaptation, counts the event, raises ``IRQ_STATUS.LINK_DOWN`` and retrains through
the schedule without a reset. Once the disturbance has ended and the PHY control has restarted its training
schedule, ``link_ok`` returns within the cold-start budget of 150,000 symbols from the start of window 1, in
either role. In manual mode ``link_ok`` follows the same qualification and loss rules, and a loss is counted
and raises ``LINK_DOWN`` but starts no retrain.

The slicer SNR used throughout the documents is 10 log10(mean((L d)^2) / mean(e^2)), where L is the slicer
level, d the decision and e the slicer error, over the measured symbols. The MSE register holds the leaky
average of e^2 in the slicer's units, so ``QUAL_THRESH`` = 1388 is 21 dB at the default level of 512.
The symbol error rate target applies to random symbols. Long runs of equal far-end symbols are a corner case
of the requirements and have no error-rate figure.

Training schedule
-----------------

The PHY control state machine outside the block runs the same schedule at both ends by switching the
transmitters on and off. The block only observes its own transmitter (a nonzero ``tx_symbol`` within the last
32 symbols) and the far-end energy after echo subtraction.

.. list-table::
   :header-rows: 1

   * - Window
     - Master TX
     - Slave TX
     - Master block
     - Slave block
   * - 1
     - on
     - off
     - echo training at the initial phase
     - acquisition: AGC, frequency and phase, FFE and DFE blind then decision-directed
   * - 2
     - off
     - on, loop-timed
     - coarse phase search, AGC, FFE and DFE, MM tracking
     - echo training, timing in holdover
   * - 3
     - on
     - off
     - integrator cleared, echo training at the found phase, timing frozen
     - tracking resumes
   * - 4
     - on
     - on
     - full-duplex tracking with a dead band on code changes
     - full-duplex tracking

The far end must stay silent while the block trains its echo canceller. A far end that is present during echo
training, or a window that does not converge within its timeout, is reported in ``TRAIN_FAIL`` and leads to a
retrain. An echo-training window ends only once the energy average has seen our echo on enough nonzero
symbols. With random ternary symbols that takes ``MSE_CFG.SHIFT`` of 3 or more, and at 2 or less the window
ends by its timeout (sequencer document, Far-end energy). A slave that starts from reset must reach the quality threshold within 150,000 symbols of the start
of window 1 with the far-end crystal anywhere within +/-200 ppm. The sequencer document gives every state and
its exit condition.

A retrain keeps the echo taps, the echo tail gain and the timing integrator and restarts the FFE, DFE, AGC, baseline wander and
offset loops from their defaults. After every failure reported in ``TRAIN_FAIL`` the timing integrator is
cleared in both roles, so ``FREQ`` reads 0 and the frequency window is centred on 0 when the retry starts. A
training start is a cold start for the timing integrator, the phase, the slip state, the echo taps and the tail
gain when no training has started since the last reset (``rst_n`` or soft reset), or when ``role_master``
differs from the role sampled at the last training start. An entry into manual mode is not a training start.

Resets
------

The block has two resets. ``rst_n`` resets everything. The soft reset (``CTRL.SOFT_RESET`` = 1) holds the DSP
units and the sequencer in reset and leaves the register bank and the ``pi_code`` register running, so
software can stop and restart the datapath without losing its settings and counters and without a jump of the
sampling clock. Both resets are synchronous. A register takes its reset value at the first clock edge that
sees the reset, so an output driven from a register shows its reset value from the cycle after that edge.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Item
     - ``rst_n`` low
     - ``CTRL.SOFT_RESET`` = 1
   * - Duration
     - Every cycle with ``rst_n`` low
     - From the cycle after the access phase of the write that sets the bit up to and including the access
       phase of the write that clears it (the units see ``rst_n`` and not ``SOFT_RESET``, with no further
       delay)
   * - Register bank
     - Every register, counter and interrupt bit takes its reset value
     - Keeps every register, counter and interrupt bit. ``SNAP_STATUS.VALID`` reads 0.
   * - DSP units and sequencer
     - In reset
     - In reset
   * - ``pi_code``
     - Loaded with 0, the only jump of the code
     - Held, also while ``FORCE_PI.ENABLE`` is set
   * - ``rx_valid``, ``link_ok``
     - Low
     - Low from the second cycle of the soft reset
   * - ``adc_data``, ``tx_symbol``
     - Ignored
     - Ignored
   * - APB
     - ``pready`` low, no transfer completes
     - ``pready`` as usual. An access that needs a unit completes with ``pslverr`` and has no effect
       (Registers, Error responses). Every other access is served normally.
   * - ``irq``
     - Low
     - Follows ``IRQ_STATUS`` and ``IRQ_ENABLE``. ``LINK_DOWN`` is set if the link was up.
   * - Events and counters
     - Counters cleared
     - An event the units raise in or before the access phase of the setting write is counted, also when it
       reaches the bank in the first cycle of the soft reset. Nothing that happens after that edge is counted
       until the soft reset ends.

A soft reset in mid-traffic abandons whatever the sequencer was doing. When it ends, the sequencer starts
from ``SEQ_IDLE`` as after ``rst_n``, so training begins as a cold start with cleared coefficients, and the
start is not counted in ``CNT_RETRAIN``. ``CTRL`` keeps the value that software wrote with the clearing
write, so the sequencer starts training, enters manual mode or stays idle as ``ENABLE`` and ``MANUAL`` say.

An APB transfer that ``rst_n`` cuts in its access phase does not complete and has no effect in that cycle.
The master keeps it on the bus, and it completes after the reset with one wait state, as a transfer whose
setup phase fell in reset (Registers, Transfers). A write cut this way therefore acts on the reset values.

The first cycle after either reset is the first cycle with ``rst_n`` high, or the cycle after the access
phase of the write that clears ``SOFT_RESET``. In that cycle:

* an APB setup phase is accepted, and the transfer completes in the next cycle with no wait state. A force,
  snapshot or retrain request in it reaches units that are already out of reset;
* the ADC sample on ``adc_data`` enters the datapath and the symbol on ``tx_symbol`` enters the echo
  canceller's delay line and the illegal-code count;
* the AGC gain is 1.0 (1024). From the second cycle it is ``AGC_CFG.GAIN_INIT``, or ``FORCE_AGC.GAIN`` while
  ``FORCE_AGC.ENABLE`` is set;
* the sequencer is in ``SEQ_IDLE``. It leaves at the edge that ends the cycle, for ``SEQ_WAIT`` when
  ``CTRL.ENABLE`` = 1 and ``MANUAL`` = 0 and for ``SEQ_MANUAL`` when both are 1. With ``ENABLE`` = 0 it
  stays in ``SEQ_IDLE``. The earliest read of ``STATUS`` after ``rst_n`` therefore shows ``STATE`` =
  ``SEQ_WAIT``, ``RETRAIN_BUSY`` = 1 and ``ROLE_MASTER`` equal to ``role_master`` (0x00000041 for a slave,
  0x00000061 for a master);
* after a one-cycle ``rst_n``, the FFE tap at the ``MAIN_POS`` of the cycle before the reset still holds that
  ``MAIN_VALUE``. It keeps it until the restart in the first ``SEQ_WAIT`` cycle clears it, so a snapshot in
  the first transfer can show it.

With ``ENABLE`` = 1 and ``MANUAL`` = 0, training starts and the loops restart in the first ``SEQ_WAIT``
cycle, which is the access phase of a transfer whose setup phase is the first cycle. A force in that
transfer therefore meets the restart (Requests that meet). The echo canceller and the DFE take the forced
word, while a force of an FFE coefficient, ``AGC_GAIN``, ``OFFSET``, ``BW`` or ``BW_TRAIN`` is lost and raises
no event. The AGC gain then follows the list above, and ``OFFSET``, ``BW`` and ``BW_TRAIN`` read 0. A snapshot
in that transfer holds the coefficients as the reset left them.

For example, a read of ``AGC_GAIN`` whose setup phase is the first cycle returns 0x00000400, a read of the
coefficient window returns 0 until software takes a snapshot, and a read of ``PI_CODE`` returns 0 after
``rst_n`` and the held code after a soft reset. With an illegal code on ``tx_symbol`` in every cycle, a
read of ``CNT_ILLEGAL_TX`` whose setup phase is the first cycle returns the count held through the reset (0
after ``rst_n``), and the read right after it, back to back, returns two more.

APB
---

The port is an APB3 slave on a 4 KB map of 32-bit registers. Byte strobes are not supported, so every write
is a whole word. Accesses to unmapped addresses and writes to read-only registers complete with ``pslverr``
and have no effect. The register map, the wait-state rule and every error response follow.

.. include:: registers.rst

Requests that meet
------------------

Only one APB transfer completes per access phase, so two bus requests never meet in one cycle. A bus request
does meet the design's own activity: an update, restart or slip of a loop, an event, or a decision of the
sequencer. A write acts at the edge that ends its access phase (cycle A below), which is also the edge at
which the activity of cycle A takes effect. The table gives the outcome of every such meeting. The meetings
with a reset are given under Resets.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Force and the LMS update or leak step of the same coefficient or loop state in cycle A
     - The force wins and the update is dropped. The other coefficients of the loop update as usual.
   * - Force and a restart of the same loop in cycle A
     - In the echo canceller and the DFE the force wins. The forced coefficient takes the forced value and the
       rest of the loop restarts. In the FFE and the front-end loops the restart wins, and the force changes
       nothing and raises no event, although its APB write completes without error. A force sent while
       software retrains or re-enables the block can therefore be lost, so it is sent again after the restart.
   * - Force of an echo tap and a master slip shift in cycle A
     - The forced tap takes the forced value and the other taps shift.
   * - Force while the loop is frozen or in HOLD
     - The force is applied and can raise ``sat_event``. The loop stays frozen, or held, at the forced value.
   * - ``FREEZE`` write and an update in cycle A
     - The update of cycle A is applied, and no update is made from cycle A + 1. The timing loop's step of
       cycle A still reaches its phase and frequency in cycle A + 1.
   * - ``AGC_GAIN`` write, restart or update while ``FORCE_AGC.ENABLE`` is set
     - ``FORCE_AGC`` wins. The gain stays at ``FORCE_AGC.GAIN``, and the write changes nothing and raises no
       event.
   * - ``FORCE_PI.ENABLE`` and the timing loop, the master's coarse search or ``FREEZE`` bit 6
     - ``FORCE_PI`` wins, as under Forces and saturation events. A coarse search stops, and starts again from
       its first phase if the loop is still searching when the force ends.
   * - Snapshot and the updates, leak steps, restarts or slip shifts of cycle A
     - The shadow holds every EC, FFE and DFE coefficient and the tail gain as they are during cycle A, before
       any of them, all taken at the same edge.
   * - Snapshot and a later force
     - The shadow keeps the value from before the force.
   * - ``CMD`` with ``RETRAIN`` and ``SNAPSHOT`` both set
     - Both act. The snapshot holds the coefficients from before the restart that the retrain causes in
       cycle A + 1.
   * - ``CMD.RETRAIN`` and a link loss declared at the edge that ends cycle A (the last ``SEQ_LINK_UP``
       cycle)
     - One retrain starts. It is counted once in ``CNT_RETRAIN`` and the loss once in ``CNT_LINK_LOSS``.
   * - ``CMD.RETRAIN`` and a training failure declared at the edge that ends cycle A (the last cycle of the
       training state)
     - One retrain starts and is counted once. The failure sets its ``TRAIN_FAIL`` bit and
       ``IRQ_STATUS.TRAIN_FAIL``.
   * - ``CMD.RETRAIN`` while the sequencer is in ``SEQ_IDLE``, ``SEQ_MANUAL`` or ``SEQ_LOSS``
     - No effect and no error. From ``SEQ_LOSS`` the retrain of the loss follows anyway.
   * - ``CTRL.ENABLE`` = 0, or a change of ``CTRL.MANUAL``, while the sequencer trains or the link is up
     - The sequencer goes to ``SEQ_IDLE``, ``SEQ_MANUAL`` or ``SEQ_WAIT`` at the edge that ends cycle A + 1.
       ``link_ok`` falls, which sets ``IRQ_STATUS.LINK_DOWN``. Nothing is counted in ``CNT_LINK_LOSS`` or
       ``CNT_RETRAIN``, and neither is the training that starts when the sequencer leaves ``SEQ_IDLE`` or
       ``SEQ_MANUAL``.
   * - ``CTRL`` write that starts training from ``SEQ_IDLE`` or ``SEQ_MANUAL``
     - The sequencer enters ``SEQ_WAIT`` at the edge that ends cycle A + 1, and in A + 2, its first
       ``SEQ_WAIT`` cycle, the loops restart as for a retrain (Training schedule). A force sent back to back
       with the ``CTRL`` write has its access phase in A + 2 and meets that restart. A force from A + 3 on is
       applied as usual.
   * - ``CTRL`` write that enters ``SEQ_MANUAL``
     - No loop restarts. Every loop keeps its state, forced values included, and runs in the mode that
       ``MANUAL_MODE`` gives it.
   * - ``CNT_CLEAR`` and an event of that counter in cycle A
     - The clear wins. The counter is 0 in cycle A + 1 and the event of cycle A is not counted, so a clear
       that meets the count to 0xFFFF does not set ``IRQ_STATUS.CNT_SAT``.
   * - ``IRQ_STATUS`` write of 1 and a new event of that bit in cycle A
     - The event wins and the bit stays set.
   * - ``TRAIN_FAIL`` write of 1 and a new failure of that reason, with A the first ``SEQ_WAIT`` cycle of
       the retrain that the failure starts
     - The failure wins. The bit stays set and ``IRQ_STATUS.TRAIN_FAIL`` is set as well. The failure reaches
       ``TRAIN_FAIL`` at the edge that ends that cycle, so a write of 1 whose access phase is the next cycle
       clears the bit.
   * - ``IRQ_ENABLE`` write and an event in cycle A
     - Both take effect, and ``irq`` follows the new status and enable bits from cycle A + 1.

A write to a configuration register while its loop runs or its window is open takes effect from cycle A + 1.
The loop keeps its state and is not restarted, and the sequencer keeps its state and timers. A new limit is
compared with what has already been counted, so a dwell, timeout, qualification or loss run or FFE leak
interval that has already reached a lowered limit ends at its next comparison. The echo leak counter counts
down instead and takes a new ``EC_LEAK.INTERVAL`` only when it reloads, after its next leak step. Six writes
have further effects:

* ``FFE_CFG.MAIN_POS`` moves the anchored main tap. From cycle A + 2 the new position holds ``MAIN_VALUE``,
  and the tap at the old position keeps its value and adapts as an ordinary tap until a restart clears it.
  The receive latency changes with p at once, so software should change ``MAIN_POS`` only while
  ``CTRL.ENABLE`` = 0, or follow the write with ``CMD.RETRAIN``.
* The FFE registers ``FFE_LEAK.SHIFT`` and compares ``FFE_LEAK.INTERVAL`` with its next leak count a clock
  ahead, so both fields take effect from cycle A + 2.
* A lowered ``TR_CFG.FREQ_LIMIT`` clamps a ``FREQ`` that lies outside the new window around the held
  frequency at the integrator's next update, which counts as a saturation event of the timing loop.
* ``MANUAL_MODE`` and ``CTRL`` reach the loops through the sequencer's output register, so in manual mode the
  new loop modes apply from cycle A + 2. The manual gear applies from cycle A + 1.
* ``EC_TAIL.K1`` reaches the floor of the training wander shift through a register in the front end, so
  the training wander steps use the new floor from cycle A + 2.
* A new ``EC_CFG.BULK_DELAY`` mixes the echo canceller's symbol windows and its tail recursion for about 2^K1
  cycles (``EC_TAIL.K1``), so software should change it only while the echo loop is frozen or in HOLD.

Forces and saturation events
----------------------------

Every adaptation loop keeps its state in saturating accumulators and reports a saturation event,
``sat_event``, which is high for one clock after a clock in which one of its accumulators had to be clamped.
The register bank counts the event in the loop's counter, one count per clock with the event high, and
sets ``IRQ_STATUS.CNT_SAT`` when that counter reaches 0xFFFF. Software can also force each loop's state.

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Loop
     - Force
     - Forced state and range
     - Counter
   * - Echo canceller
     - ``EC_COEF[k]``
     - coefficient, [-2^23, 2^23 - 1]
     - ``CNT_SAT_EC``
   * - FFE
     - ``FFE_COEF[k]``
     - coefficient, [-2^23, 2^23 - 1]
     - ``CNT_SAT_FFE``
   * - DFE
     - ``DFE_COEF[k]``
     - coefficient, [-2^19, 2^19 - 1]
     - ``CNT_SAT_DFE``
   * - AGC
     - ``AGC_GAIN``, ``FORCE_AGC``
     - gain accumulator, word x 1024 in [0, 2^24 - 1]
     - ``CNT_SAT_FE``
   * - Baseline wander
     - ``BW``, ``BW_TRAIN``
     - slicer and training corrections, [-2^23, 2^23 - 1]
     - ``CNT_SAT_FE``
   * - Offset
     - ``OFFSET``
     - offset accumulator, [-2^23, 2^23 - 1]
     - ``CNT_SAT_FE``
   * - Timing
     - ``FORCE_PI``
     - ``pi_code``, every 7-bit code
     - ``CNT_SAT_TR``

A force word is read as a signed 32-bit number (for ``AGC_GAIN``, times 1024). A word outside the
accumulator's range loads the nearest end of the range and raises the loop's ``sat_event`` in the next
cycle, exactly as an update whose sum had to be clamped. It therefore counts once in the loop's counter and
can set ``IRQ_STATUS.CNT_SAT``. A word inside the range loads unchanged and raises no event. For example,
writing 0x00080000 (2^19) to ``DFE_COEF[3]`` loads 524287 into tap 4, ``sat_event`` of the DFE is high in the
cycle after the write's access phase and ``CNT_SAT_DFE`` shows one more from the cycle after that. Writing
0xFFFFFFFF to ``AGC_GAIN`` loads a gain of 0 and counts in ``CNT_SAT_FE``.

Events are counted per clock and per loop, not per tap. A clamped force and a clamped update in the same
clock, or two front-end loops saturating together, count once.

Every loop, the echo canceller included, counts only the value it loads, so an update sum outside the range
that a force, a restart or a slip shift of the same clock replaces raises no event.

Only a force that is applied can raise the event. A force to a coefficient beyond the tap count or to the
anchored FFE main tap, a write refused during soft reset, a front-end or FFE force that a restart of the
same cycle overrides, and an ``AGC_GAIN`` write while ``FORCE_AGC.ENABLE`` holds the gain change nothing and
raise no event.

Two forces cannot be out of range. ``FORCE_PI.CODE`` is a 7-bit code and every value is a valid target,
and ``FORCE_AGC.GAIN`` x 1024 always fits the 24-bit gain accumulator. These forces never clamp, so they
never raise ``sat_event``. While ``FORCE_PI.ENABLE`` is set the timing loop makes no steps and its
frequency holds, so from the third cycle of the force the timing loop raises no event at all. A step taken
just before the force can still show its event in the first two.

Observation points
------------------

The testbench may observe the error bus inside the top level (instance ``err_bus`` of ``dfy_top``: ``valid``,
``decision``, ``slicer_in``, ``error``) to measure the slicer SNR, and the echo path (instance ``echo_bus``:
``estimate``, ``residual``) to measure the ERLE where the front end subtracts the estimate. Nothing else
inside the block is part of this specification.

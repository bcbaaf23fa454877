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
     - 1 for master, 0 for slave. Sampled when training starts or restarts.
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
     - Decision, same encoding. Meaningful while ``rx_valid`` is high.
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
by one at every slip and corrects the estimates already in flight, so the echo estimate stays exact. A wrap hysteresis (``TR_CFG.HYSTERESIS``, 8 codes by
default) keeps phase dither around the wrap from causing repeated slips.

Receive stream
--------------

``rx_symbol`` carries one decision per clock while ``rx_valid`` is high. The latency from ``adc_data`` to
``rx_symbol`` is 12 + p clocks, where p is the FFE main-tap position (``FFE_CFG.MAIN_POS``, 3 by default),
plus one clock per entry held in the elastic buffer. ``rx_valid`` is low in reset, while the sequencer trains
and after a link loss. In manual mode it follows the receive stream. Note that after either reset the first p
decisions of the stream come from the cleared FFE delay line (samples taken in reset count as 0), so in manual
mode software should skip them.

``link_ok`` rises when the MSE has stayed below ``QUAL_THRESH`` for ``QUAL_TIME`` in full-duplex tracking. It
falls on a link loss: for ``LOSS_TIME`` the MSE stays above ``LOSS_THRESH`` or the received signal level stays
below ``LEVEL_MIN``. On a loss the block also drops ``rx_valid``, freezes adaptation, counts the event, raises
``IRQ_STATUS.LINK_DOWN`` and retrains through the schedule without a reset.
Once the disturbance has ended and the PHY control has restarted its training schedule, ``link_ok`` returns
within the cold-start budget of 150,000 symbols from the start of window 1, in either role.

The slicer SNR used throughout the documents is 10 log10(mean((L d)^2) / mean(e^2)), where L is the slicer
level, d the decision and e the slicer error, over the measured symbols. The MSE register holds the leaky
average of e^2 in the slicer's units, so ``QUAL_THRESH`` = 1388 is 21 dB at the default level of 512.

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
retrain. A slave that starts from reset must reach the quality threshold within 150,000 symbols of the start
of window 1 with the far-end crystal anywhere within +/-200 ppm. The sequencer document gives every state and
its exit condition.

A retrain keeps the echo taps, the echo tail gain and the timing integrator and restarts the FFE, DFE, AGC, baseline wander and
offset loops from their defaults. When ``role_master`` differs from the role of the previous training, the
retrain is a cold start for the timing integrator, the phase, the slip state, the echo taps and the tail gain.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - ``rst_n`` low
     - Every register of the block takes its reset value and ``pi_code`` is loaded with 0. ``pready`` is low,
       so no APB transfer is accepted. ``rx_valid`` and ``link_ok`` are low, ``adc_data`` and ``tx_symbol`` are
       ignored.
   * - ``CTRL.SOFT_RESET`` = 1
     - Every DSP unit and the sequencer are held in reset. The register bank keeps its configuration and
       counters and answers its own registers normally. ``pi_code`` holds its value. Accesses whose target is
       in reset (coefficient window reads and writes, writes to ``AGC_GAIN``, ``OFFSET``, ``BW`` and ``BW_TRAIN``,
       ``CMD.SNAPSHOT``, ``CMD.RETRAIN``) complete with ``pslverr`` and have no effect. ``rx_valid`` and
       ``link_ok`` are low.

The first cycle after either reset ends accepts an APB access and an ADC sample. Soft reset is cleared by
writing ``CTRL.SOFT_RESET`` = 0 over the same bus, which is why it never stalls the bus.

APB
---

The port is an APB3 slave on a 4 KB map of 32-bit registers. Byte strobes are not supported, so every write
is a whole word. Accesses to unmapped addresses and writes to read-only registers complete with ``pslverr``
and have no effect. The register map, the wait-state rule and every error response follow.

.. include:: registers.rst

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests in the same cycle
     - Outcome
   * - Coefficient force and LMS update of that coefficient
     - The force wins and the update is dropped.
   * - Snapshot and force of a coefficient
     - The snapshot holds the value before the force. The live coefficient takes the forced value.
   * - Counter clear and counter increment
     - The clear wins. The event of that cycle is not counted.
   * - ``IRQ_STATUS`` write-one-to-clear and a new event of that bit
     - The event wins and the bit stays set.
   * - Retrain request and link loss
     - One retrain starts. It is counted once in ``CNT_RETRAIN`` and the loss once in ``CNT_LINK_LOSS``.
   * - Coefficient window access or command during soft reset
     - ``pslverr``, no effect.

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
clock, or two front-end loops saturating together, count once. Freeze and HOLD stop the updates but not a
force or its event.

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

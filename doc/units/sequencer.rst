Start-up sequencer
==================

The sequencer (``dfy_sequencer``) decides what every adaptation loop does. It watches the local
transmitter and the far-end energy after echo subtraction, follows the four training windows of the
schedule for both roles, steps each loop through its gear table, estimates the MSE and the signal level
from the error bus, raises and drops ``link_ok``, and retrains after a loss or a failed window. It also
owns the decision output register and the elastic buffer that absorbs master slips.

The unit is split into ``dfy_seq_activity`` (transmit activity and density, far-end energy),
``dfy_seq_estimator`` (MSE and level), ``dfy_seq_average`` (the leaky average used by both), ``dfy_seq_fsm`` (state machine,
timers, events), ``dfy_seq_gear`` (one instance per loop) and ``dfy_seq_output`` (output stage).

All times in this document are counted in clock cycles, one symbol period each. Register fields that hold
a time (``SEQ_TIMEOUT_*``, ``QUAL_TIME``, ``LOSS_TIME`` and the gear dwells) are in units of 16 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - ``rst_n`` is the DSP reset (block reset or soft reset)
   * - ``role_master``
     - input
     - sampled when training starts or restarts, and on entry into manual mode
   * - ``tx_symbol``
     - input
     - local transmit symbol, for the activity detector
   * - ``err``
     - ``dfy_err_if.sink``
     - MSE, level and decisions for the output
   * - ``echo``
     - ``dfy_echo_if.mon``
     - ``residual`` for the far-end energy
   * - ``sample``
     - ``dfy_sample_if.mon``
     - not used by the logic
   * - ``ec_loop`` ... ``ofs_loop``
     - ``dfy_loop_if.seq``
     - ``mode``, ``shift``, ``restart`` out, ``freeze`` in
   * - ``timing``
     - ``dfy_timing_if.seq``
     - ``mode``, ``kp_shift``, ``ki_shift``, ``clear_int``, ``cold_start``, ``role_master`` out;
       ``search_done`` and ``slip_bwd`` in (``slip_fwd`` is seen as a bubble on the error bus)
   * - ``cfg``
     - ``dfy_cfg_if.seq_unit``
     - ``ctrl``, ``manual``, ``seq`` and ``ffe.main_pos`` in, ``status`` and ``tx_active`` out
   * - ``rx_symbol``, ``rx_valid``, ``link_ok``
     - output
     - registered

Detectors and estimators
------------------------

Transmit activity
~~~~~~~~~~~~~~~~~

``tx_active`` is a register. It is high in cycle t+1 exactly when ``tx_symbol`` was +1 or -1 in at least
one of the cycles t-31 to t. The illegal code counts as zero. ``cfg.tx_active`` carries the same signal
to the echo canceller.

Leaky average
~~~~~~~~~~~~~

The MSE, the level, the far-end energy and the transmit density use the same average with s = ``MSE_CFG.SHIFT``
(``mse_shift``, 0 to 15, default 7, so the time constant is 128 symbols):

.. code-block:: none

   acc[n+1] = acc[n] - floor(acc[n] / 2^s) + x[n]        (only on an input marked valid)
   out      = min(floor(acc / 2^s), 2^W - 1)             (registered)

x is clamped to W bits before it enters. The accumulator has W + 15 bits and cannot pass W x 2^s for a
fixed s. After s is lowered the output clamps at 2^W - 1 and decays again, and the sum is clamped instead
of wrapping. In steady state with a constant input x the output is x.

The MSE's error is registered, squared into a register and accumulated, and the level and the far-end
energy have the same two registers ahead of their accumulators. The output register takes floor(acc / 2^s)
of the same cycle. A new ``MSE_CFG.SHIFT`` written in cycle A applies to the accumulator and the output
register from A + 1.

MSE
~~~

x[n] = min(e[n]^2, 2^20 - 1), where e is ``err.error`` in Z units, taken only when ``err.valid`` is high,
and W = 20. An error on the bus in cycle t reaches ``status.mse`` in cycle t+4. The PAM3 signal power at
slicer level L is 2/3 L^2, so at L = 512 the quality threshold 1388 is 174763 / 1388, about 21 dB of slicer
SNR, the decision-directed threshold 20000 is 9.4 dB and the loss threshold 8000 is 13.4 dB.

The accumulator is preset to (2^20 - 1) x 2^s at every training start and on entry into QUALIFY. The preset
replaces the accumulator at the edge that enters WAIT or QUALIFY, and an input of that edge is dropped. From the
preset the MSE needs about 2^s x ln(2^20 / threshold) symbols (at s = 7 about 500 symbols to 20000 and
840 to 1388) to fall below a threshold, even with a perfect error, so old values never qualify a link.

The output register shows the preset only two edges after ``mse_preset``. So that no state acts on an MSE
from before the preset, the MSE threshold flags are formed from the preset value 2^20 - 1 instead of the
output in the cycle with ``mse_preset`` high and in the cycle after it. Counting the first cycle of the new
state (WAIT or QUALIFY) as cycle 1, the flags show the preset in cycles 1 to 3, whatever state follows,
and can first be met in cycle 4. An exit on the MSE (ACQ_BLIND to ACQ_DD, QUALIFY to LINK_UP, ``link_ok``
rising in MANUAL) therefore happens in cycle 5 at the earliest, and with s = 7 and the default thresholds
hundreds of cycles later. For example, a slave whose retry leaves WAIT after one cycle enters ACQ_BLIND in
cycle 2 and stays there until the MSE has decayed from the preset.

Level
~~~~~

x[n] = min(\|``err.slicer_in``\|, 8191) on valid symbols, W = 13, same pipeline as the MSE
(``status.level``). With equiprobable PAM3 at L = 512 the level is about 341. An open cable leaves only
noise and small slicer inputs, so the level falls below ``LEVEL_MIN`` (default 128).

Far-end energy
~~~~~~~~~~~~~~

x = min(r^2 / 16, 2^20 - 1) every cycle, where r is ``echo.residual`` (SAMPLE units, so x is in ADC LSB^2).
The residual in cycle t reaches the energy in cycle t+4. The far end counts as present when

.. code-block:: none

   far_present = (energy > FAR_END_THRESH) and (tx_settled or echo_quiet)

``tx_settled`` is high once ``tx_active`` has been low for 128 cycles, longer than the echo canceller span
plus bulk delay and pipeline. In the cycle in which ``tx_settled`` rises the energy accumulator is cleared,
so echo energy from before the transmitter stopped never reads as a far end. The average output and the
threshold flag still hold the old energy for two more cycles, so the ``tx_settled`` term of ``far_present``
rises two cycles after ``tx_settled`` and falls with it. Without the delay, the untrained echo that follows
a cold start reads as a far end for two cycles once the transmitter stops. ``echo_quiet`` belongs to an
echo-training state (ECHO_TRAIN or HOLDOVER). It is cleared on entry and set when the local transmitter is
active, ``echo_fed`` is high, the energy is below ``FAR_END_THRESH`` / 2 and a hold-off of 8 x 2^s cycles
has run. The hold-off count is 0 in the first cycle of the state and in every cycle after one with
``tx_active`` low or with the energy flag not below ``FAR_END_THRESH`` / 2, and goes up by one in every
other cycle. It has run in a cycle whose count is at least 8 x 2^s, and ``echo_quiet`` is high from the
next cycle. The energy must therefore stay low for eight time constants, because a 2^s-symbol average of a
residual that spans several taps swings well beyond a factor of two on random symbols. On the seven-tap
echo of 507 LSB^2 in ``test-top-quiet`` the average at s = 5 fell to 184 LSB^2 within 3,500 random
symbols, but in a cycle model of 200 runs of 12,000 symbols it never stayed below 200 for the hold-off at
any s from 3 to 7.

``echo_fed`` tells whether the average has seen the echo. Next to the energy, the activity block keeps the
transmit density, the same leaky average with W = 6, the same shift s and the same clear, of x = 32 for a
nonzero symbol and 0 for any other. Its output is registered like the energy. The truncated decay keeps it less
than 1 above the exact average, so an output above 16 means that more than half of the recent symbols,
weighted as in the energy, were nonzero. ``echo_fed`` is high in a cycle when the density output was above
16 in each of the 128 cycles before it, and low from reset and after every cycle with an output of 16 or
less.

Both averages use the same filter, so the echo part of the energy is the density seen through the echo
taps. The echo of a symbol through tap i with bulk delay B reaches the energy flag 8 + B + i cycles after
the symbol was sent, at most 118 cycles, and the density output 2 cycles after it. While ``echo_fed`` is
high, every tap's share of the expected energy therefore holds at least half of the echo that a nonzero
symbol in every cycle would give, and an energy below ``FAR_END_THRESH`` / 2 means an expected echo below
``FAR_END_THRESH`` at any later density. Zero runs and sparse patterns lower the density as they lower the echo in the
energy, whatever their length, and at the entry of a window the density and the energy rise together. Take
a run of 28 zeros at s = 5 in random ternary symbols. The density falls from about 21 to about 9,
``echo_fed`` goes low, and it is high again 128 cycles after the density is back above 16. At s = 7 eight
runs of 31 zeros, each followed by one nonzero symbol, take the density to 16 or less in the second run.

Random ternary symbols hold the density near 21. At s = 6 and above its dips to 16 are rare, and
``echo_fed`` is high in over 99 % of the cycles. At smaller s the density follows fewer symbols, so
``echo_fed`` is high in about 87 % of the cycles at s = 5, 35 % at 4, 2 % at 3, a few cycles in a
million at 2 and never at 0 or 1. At s = 3 half of the windows see ``echo_quiet`` within about 1,300
cycles of their start, and at s of 2 or less an echo-training window ends only on symbols with fewer zeros,
or by its timeout. The rule counts on the expected energy of independent symbols, which is the sum of the
tap energies. A residual whose mean lies below ``FAR_END_THRESH`` / 2 but whose average still swings
above ``FAR_END_THRESH``, and the energy of ordered symbol patterns, are in the known issues.

Once set, ``echo_quiet`` holds until the next entry into an echo-training
state or the next training start. ``FAR_END_THRESH`` defaults to 400 (20 LSB rms). A far end at amplitude A
LSB gives 2/3 A^2, so it is found from A = 25 LSB up.

The threshold comparisons (``energy``, ``mse`` against ``DD_THRESH``, ``QUAL_THRESH``, ``LOSS_THRESH`` and
``level`` against ``LEVEL_MIN``) are registered once more before the state machine uses them. After a
preset the MSE comparisons follow the rule given under MSE.

Gear schedules
--------------

Every loop has a gear index 0 to 3 and reads row ``gears[schedule][gear]`` of the gear table. The echo
canceller uses ``SCHED_EC_TRAIN`` while its mode is TRAIN and ``SCHED_EC_TRACK`` otherwise; the other loops
use their own row. ``loop.shift`` is the gear's ``shift``; the timing loop gets ``kp_shift`` = ``shift``
and ``ki_shift`` = ``shift2``.

A gear g < 3 lasts max(1, 16 x dwell[g]) active cycles, then the index moves to g+1. A cycle is active when
the loop's mode is not HOLD and its ``freeze`` input is low (the timing loop has no freeze input here).
Gear 3 holds, its dwell is ignored. The index returns to 0 on the state entries marked R in the table
below, and for every loop at each training start. The gear, mode and shift change on the same clock edge as
the state.

Training state machine
----------------------

The states are those of ``seq_state_e``. Priority in every cycle: ``ctrl.enable`` low forces IDLE,
then ``ctrl.manual`` forces MANUAL, then the rules below. Leaving IDLE or MANUAL starts training in WAIT.

Loop modes
~~~~~~~~~~

T = TRAIN, K = TRACK, F = TRACK_FD, H = HOLD. R marks a gear restart on entry into the state.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 8 26

   * - State
     - EC
     - FFE
     - DFE
     - AGC
     - BW
     - OFS
     - Timing
   * - IDLE, LOSS
     - H
     - H
     - H
     - H
     - H
     - H
     - H
   * - WAIT
     - H
     - H
     - H
     - H
     - H
     - T
     - H
   * - ECHO_TRAIN, HOLDOVER
     - T R
     - H
     - H
     - H
     - T R
     - T
     - H
   * - SEARCH
     - H
     - H
     - H
     - H
     - H
     - T
     - T R
   * - ACQ_BLIND
     - H
     - T R
     - T R
     - T R
     - H
     - T
     - K R
   * - ACQ_DD
     - H
     - K R
     - K R
     - K R
     - K R
     - T
     - K
   * - RESUME
     - H
     - K
     - K
     - K
     - K R
     - T
     - K
   * - QUALIFY
     - F R
     - K
     - K
     - K
     - K R
     - T
     - F
   * - LINK_UP
     - F
     - K
     - K
     - K
     - K
     - T
     - F
   * - MANUAL
     - ``manual.mode``
     -
     -
     -
     -
     -
     - gear ``manual.gear`` for all

The echo canceller enters QUALIFY on gear 0 of ``SCHED_EC_TRACK``, its re-convergence gear. The slave's
timing loop keeps the gear it reached in acquisition through HOLDOVER (mode HOLD, the integrator keeps the
frequency) and RESUME, and enters QUALIFY on that gear. The master's timing loop is held in ECHO_TRAIN and
enters QUALIFY on the gear it had at the end of window 2. In QUALIFY and LINK_UP both roles track in
TRACK_FD, with the held frequency and the dead band of the timing document.

Windows and transitions
~~~~~~~~~~~~~~~~~~~~~~~

Each state of a window has a done condition and a timeout (``SEQ_TIMEOUT_*`` x 16 cycles, 0 disables it),
counted from the state entry while done has not been met. ACQ_BLIND and ACQ_DD share one count. Once done
has been met the state waits for the next window without limit, because the window lengths belong to the
PHY control outside the block.

.. list-table::
   :header-rows: 1
   :widths: 14 12 30 44

   * - State
     - Role, window
     - Done
     - Exits (first match wins)
   * - WAIT
     - both
     - none
     - master: ``tx_active`` to ECHO_TRAIN, after a retrain counted only once ``tx_active`` has been low in
       WAIT; ``far_present`` with the transmitter off to SEARCH (master) or ACQ_BLIND (slave)
   * - ECHO_TRAIN
     - master 1
     - echo_done
     - transmitter off and ``far_present`` to SEARCH, trained or not (window 3 trains the echo again);
       far_overlap, trained or not: FAR_END_IN_ECHO; timeout: ECHO_TIMEOUT
   * - ECHO_TRAIN
     - master 3
     - echo_done
     - ``far_present`` and echo_done to QUALIFY; ``far_present`` and not done: FAR_END_IN_ECHO while
       transmitting, else ECHO_TIMEOUT; timeout: ECHO_TIMEOUT
   * - HOLDOVER
     - slave 2
     - echo_done
     - ``far_present`` and echo_done to RESUME; otherwise as master window 3
   * - SEARCH
     - master 2
     - ``search_done``
     - ``tx_active`` or timeout: SEARCH; ``search_done`` (ignored in the first 4 cycles) to ACQ_BLIND
   * - ACQ_BLIND
     - slave 1, master 2
     - none
     - ``tx_active`` or timeout: ACQ_TIMEOUT; MSE < ``DD_THRESH`` to ACQ_DD
   * - ACQ_DD
     - slave 1, master 2
     - acq_done
     - ``tx_active``: to HOLDOVER (slave) or ECHO_TRAIN window 3 (master) if done, else ACQ_TIMEOUT;
       timeout: ACQ_TIMEOUT
   * - RESUME
     - slave 3
     - none
     - ``tx_active`` to QUALIFY, counted only after ``tx_active`` has been low in RESUME, because the window-2
       transmitter still reads as active for 32 cycles after it stops
   * - QUALIFY
     - both 4
     - qualified
     - qualified to LINK_UP; timeout: QUALIFY_TIMEOUT
   * - LINK_UP
     - both 4
     - none
     - loss or a full output buffer to LOSS
   * - LOSS
     - both
     - none
     - after one cycle a retrain to WAIT

The conditions are:

- echo_done = ``echo_quiet`` and the echo canceller on gear 3 of ``SCHED_EC_TRAIN``.
- far_overlap = in window 1, ``far_present`` and ``tx_active`` high together in 64 consecutive cycles. The
  64th of them is the deciding cycle, as for qualified and loss below: if both are high in cycles t-63 to
  t, the state is WAIT in cycle t+1 with FAR_END_IN_ECHO on ``fail_event``. A run of 63 cycles never fails,
  and a run that breaks starts again from 0.
- acq_done = in ACQ_DD, MSE < ``DD_THRESH``, and the FFE and timing loops on gear 3. The slave must reach
  timing gear 3 before its transmitter starts, because window 2 runs on the frequency held at that gear.
- qualified = MSE < ``QUAL_THRESH`` and level >= ``LEVEL_MIN`` in max(1, 16 x ``QUAL_TIME``) consecutive
  cycles (default 1024). The level term keeps a silent line, whose decisions are all 0 and whose MSE is small,
  from qualifying.
- loss = MSE > ``LOSS_THRESH`` or level < ``LEVEL_MIN`` in max(1, 16 x ``LOSS_TIME``) consecutive cycles
  (default 512), counted only in LINK_UP.

A failure (the outcomes in capitals above) pulses its bit of ``status.fail_event`` and starts a retrain in
the same edge.

Window 1 needs its own far-end rule, because the schedule can reach full duplex while the master still
takes itself to be in window 1. A master that retrains in a quiet stretch at the end of window 2 (an
acquisition timeout, or a software retrain) sees its transmitter low in WAIT at once and takes window 3 as
window 1. A master whose far end stays silent through window 2 never leaves window 1 before window 3 either.
In both cases the echo is done when the partner starts window 4. Window 1 has no exit into full duplex, so
if a far end only failed an echo that is not yet done, the canceller and the training wander loop would
adapt on the far-end signal until the PHY control restarts the schedule. A far end heard over our own
transmitter therefore ends window 1 as FAR_END_IN_ECHO, trained or not. The retrain waits in WAIT until the
transmitter goes quiet in the restart gap, and ``far_present`` stays low there, because the retrain cleared
``echo_quiet`` and the energy average is cleared when ``tx_settled`` rises. The next window 1 then starts
cleanly.

The rule counts 64 cycles rather than one, which is twice the activity span. When window 2 follows window 1
without a gap, ``tx_active`` still reads high for up to 32 cycles after our last symbol, while the
partner's signal is already in the energy, so a one-cycle rule would fail a master in the first cycles of
window 2 and retrain it before its search. Window 3 and HOLDOVER
keep the immediate rule, because there a done echo and a far end is the normal way into the next window.

The master's rule in WAIT is there because a retrain starts inside a transmit window. After a loss in
window 4 the transmitter still reads as active for 32 cycles, and after a failure in window 1 or 3 until the
window ends. Taking that activity as window 1 would start echo training in the PHY control's restart gap,
where the echo timeout and the echo gears would run down without a transmitter. A start from IDLE or
MANUAL takes ``tx_active`` at once. The master leaves window 1
unconditionally because only the window-3 training counts. A slave whose transmitter starts before
acquisition is done, or a master still in SEARCH when its transmitter starts, fails, because holdover or
echo training on a receiver that has not locked cannot work.

With the defaults the schedule needs, from the start of each window: about 10,800 cycles of window 1 for a
slave (blind phase plus 640 x 16 cycles of timing and FFE gears), about 19,100 cycles plus the blind phase of
window 2 for a master (about 170 cycles to see the far end, 16 x (``SEARCH_DWELL`` + 11) = 8,368 cycles of
coarse search, walks of up to 364 cycles and the same 640 x 16 cycles of gears), 7,168 cycles plus the echo
convergence in the echo windows (448 x 16 cycles of echo gears), and in window 4 the MSE decay from the
preset (about 840 cycles) plus 1024 cycles of qualification. A PHY control that ends the master's window 2
earlier makes the master fail with ACQ_TIMEOUT when its transmitter starts window 3.

Retrain
-------

A training start samples ``role_master`` into ``timing.role_master`` and ``status.role_master``, enters
WAIT and, in the first WAIT cycle, pulses ``restart`` on the FFE, DFE, AGC, BW and OFS loops. This warm
start keeps the echo taps and the timing integrator. It is a cold start when no training has started since
the last reset (``rst_n`` or soft reset), or when the sampled role differs from the role sampled at the last
training start. ``ec_loop.restart`` and ``timing.cold_start`` then pulse in the same cycle as well, clearing
the echo taps, the tail gain and the timing integrator, phase and slip state.

An entry into MANUAL samples ``role_master`` into ``timing.role_master`` and ``status.role_master`` too,
but it is not a training start and plays no part in the cold-start decision. For example, a soft reset that
ends in MANUAL is followed by a cold start when training begins, whatever software forced into the taps in
MANUAL. After a training with role R, a manual entry with the other role and a training with that role again
give a cold start, while a training with R after the same manual entry is warm.

``timing.clear_int`` is a one-cycle pulse that clears the timing unit's frequency integrator (what it clears
is given in the timing recovery document, Frequency limit). It is high in two cases:

- in the first cycle of the master's window-3 ECHO_TRAIN, so the master trains its echo on a frequency of 0;
- in the first WAIT cycle after every failure, whatever its cause (ECHO_TIMEOUT, FAR_END_IN_ECHO,
  ACQ_TIMEOUT, SEARCH or QUALIFY_TIMEOUT) and whatever the role sampled for the retrain. This is the cycle
  in which ``fail_event`` reports the failure.

A training that failed may have left the integrator far off, for example a pull-in driven into the
``FREQ_LIMIT`` clip by a burst, or one that settled on a wrong frequency, held it through HOLDOVER and ended
in QUALIFY_TIMEOUT. Clearing it with every failure means that the next training starts its pull-in from 0,
as after a cold start, so a wrong frequency never carries from one training to the next. A retrain after a
loss or on ``ctrl.retrain`` keeps the frequency.

A retrain starts on a loss (through LOSS), on a failure, or on ``ctrl.retrain`` in any state except IDLE,
MANUAL and LOSS. ``ctrl.retrain`` is a one-cycle request, and a cycle with it high in WAIT starts training
again. A request in the same cycle as a loss is absorbed: the state goes to LOSS, ``link_loss_event``
pulses once and one retrain follows with one ``retrain_event``. A request in the same cycle as a failure
also gives one retrain, with the failure reported.

On a loss ``link_ok`` and ``rx_valid`` fall in the first LOSS cycle and every loop is on HOLD. WAIT keeps
the loops on HOLD (except the offset loop) until the schedule starts again.

Manual mode
-----------

In MANUAL every loop takes its mode from ``manual.mode`` (indexed by ``loop_e``) and every gear index is
``manual.gear``; the echo canceller reads the TRAIN or TRACK row by its manual mode. Gears do not step,
and no restart or clear is pulsed. The output stage runs as in LINK_UP, so ``rx_valid`` follows
``err.valid`` through the buffer. ``link_ok`` rises (with ``link_up_event``) when the qualification rule
holds and falls (with ``link_loss_event``) on the loss rule or a full buffer, with no state change. The
qualification run counts only while ``link_ok`` is low and the loss run only while it is high, each from 0.
A full buffer while ``link_ok`` is low is not a loss.

Output stage
------------

``rx_symbol`` and ``rx_valid`` are registered from the error bus and are enabled only in LINK_UP and
MANUAL, aligned with the state. Elsewhere both are zero and the buffer is empty. With an empty buffer a
decision on the bus in cycle t is on ``rx_symbol`` in cycle t+1 (``LAT_RX_OUT``).

A backward slip (``timing.slip_bwd`` in cycle t) marks the bus cycle t + 13 + p, where p is
``FFE_CFG.MAIN_POS`` and 13 = ``LAT_AFE_NOMINAL`` + ``LAT_FE`` + ``LAT_FFE_PIPE`` + ``LAT_DFE``; that cycle
carries the decision of the first sample at the new code. The delay counts cycles, so a bubble between the
slip and the marked decision would move the placeholder by one symbol. If the marked cycle is valid, a
placeholder ``SYM_ZERO`` is queued in front of its decision. Every cycle the oldest queued symbol leaves
with ``rx_valid`` high. A cycle with no valid decision (a forward-slip bubble) drains one entry, and only
with an empty buffer does it appear as ``rx_valid`` low. For example, after one backward slip the latency
is 2; a later forward slip brings it back to 1 with no gap at ``rx_valid``.

The buffer holds up to 3 symbols. A cycle that would leave 4 (four net backward slips) outputs nothing,
empties the buffer and counts as a loss: LINK_UP goes to LOSS in the same edge, MANUAL drops ``link_ok``.

Status and events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``state``
     - the state register
   * - ``link_ok``
     - same as the port
   * - ``role_master``
     - the role sampled at the last training start or manual entry
   * - ``mse``, ``level``
     - the estimator outputs
   * - ``fail_event``
     - one cycle, one-hot by ``FAIL_*``, in the first WAIT cycle of the retrain it starts
   * - ``link_up_event``
     - one cycle, first LINK_UP cycle, or ``link_ok`` rising in MANUAL
   * - ``link_loss_event``
     - one cycle, first LOSS cycle, or ``link_ok`` falling on the loss rule in MANUAL. Disable, manual
       entry and a software retrain drop ``link_ok`` without this event.
   * - ``retrain_event``
     - one cycle, first WAIT cycle of a retrain (not of the start from IDLE or MANUAL)
   * - ``retrain_busy``
     - high in every state except IDLE, LINK_UP and MANUAL

Reset
-----

In reset every register clears: state IDLE, loops on HOLD, outputs low, estimators zero and no training
recorded (see Retrain for the cold start that follows). A soft reset does the same.

Checker
-------

``dfy_sequencer_chk`` asserts: ``rx_valid`` and ``link_ok`` low after a reset cycle and only in LINK_UP or
MANUAL; ``link_ok`` high in LINK_UP; buffer occupancy below 4, no output without a queued or arriving
decision, and an empty, silent buffer after a full cycle; no estimator accumulator overflow and a known
MSE; a legal state, one-hot failures and HOLD in IDLE and LOSS; every retrain and failure event in WAIT and
LOSS left after one cycle; restarts only in WAIT and an echo restart only with a cold start; the master's
WAIT rule after a retrain; the window-1 far-end rule ending window 1 at the edge after the 64th cycle of
overlap and at no other edge; and ``clear_int`` in exactly the two cases of the retrain section. It also
checks three rules above cycle by cycle: the MSE flags after a preset and the earliest MSE exit
(``a_mse_flags_follow_preset``, ``a_mse_flags_low_after_preset``, ``a_acq_dd_after_decay``,
``a_link_up_after_decay``), the cold-start decision (``a_cold_start_rule``, ``a_cold_start_at_start``) and
the hold-off of ``echo_quiet`` (``a_echo_quiet_holdoff``). It keeps its own model of the transmit density
and ``echo_fed``, compares ``echo_fed`` with it in every cycle (``a_echo_fed_model``) and lets
``echo_quiet`` rise only after a cycle with the model's ``echo_fed`` high (``a_echo_quiet_needs_fed``).

Verification status
-------------------

The sequencer has no unit testbench in the suite. Its rules are checked by the bound checker in the
top-level tests, and the test plan lists the top-level tests that exercise them. The window-1 far-end rule is
covered by ``test-top-far`` (``far_retrain_gap`` and ``far_silent_window2``), and ``echo_quiet`` on a line with
our echo alone by ``test-top-quiet``. ``cover_sequencer`` in
``test-top-cover`` reaches a disable and a manual entry from every training state, ``clear_int`` with an ACQ_TIMEOUT and with other failures
(``c_clear_int_acq_timeout``, ``c_clear_int_other_failure``), and a loss on a full output buffer, on
one-cycle gears and thresholds set by the test. The thresholds and dwells have not been run against the
real loops.

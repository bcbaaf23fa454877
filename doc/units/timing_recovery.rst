Timing recovery
===============

The timing unit (``dfy_timing_recovery``) recovers the far-end symbol phase and drives the
phase-interpolator code ``pi_code``. A Mueller-Muller detector compares the front-end output with the final
decisions, a proportional-integral loop filter turns its error into a modular phase, and a slew limiter
moves ``pi_code`` toward that phase by at most one step per clock. In full-duplex tracking both roles move the code only
when a filtered detector error leaves a dead band. The master's frequency holds there, and the slave's moves
by a small nudge at each of those steps. In the master the
unit also runs the coarse phase search and the wrap hysteresis, and reports slips.

We run the detector on the FFE input rather than the slicer input. The FFE and the DFE would otherwise null
the pre- and postcursor that the detector measures, and the timing loop and the FFE would fight over one
quantity. The decisions still come from the slicer, delayed so that each one meets the FE sample that sat at
the FFE main tap when it was made.

The unit is split into ``dfy_tr_detector`` (alignment and detector), ``dfy_tr_loop_filter`` (gain shifts,
frequency integrator and its clip window, phase register, full-duplex filtered error and dead band),
``dfy_tr_slew`` (slew limiter, hysteresis, slip pulses) and ``dfy_tr_search`` (coarse search). The top
module only decodes the mode and picks the code target.

A code step of one is 1/128 UI, and a larger code samples later in both roles. Time is counted in clock
cycles, one symbol each, and "during cycle t" means the clock period after edge t.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - symbol clock
   * - ``rst_n``
     - input
     - block reset; the only reset that loads ``pi_code``
   * - ``dsp_rst_n``
     - input
     - DSP reset (block or soft reset); resets everything except ``pi_code``, which it holds
   * - ``sample``
     - ``dfy_sample_if.tr``
     - FE output ``valid`` and ``data`` (X, signed 10 bits)
   * - ``err``
     - ``dfy_err_if.sink``
     - ``valid`` and ``decision``
   * - ``timing``
     - ``dfy_timing_if.tr``
     - ``mode``, ``kp_shift``, ``ki_shift``, ``clear_int``, ``cold_start``, ``role_master``, ``freeze`` in;
       ``pi_code``, ``freq``, ``search_done``, ``slip_fwd``, ``slip_bwd``, ``sat_event`` out, all registered
   * - ``cfg``
     - ``dfy_cfg_if.tr_unit``
     - ``tr.force_en``, ``tr.force_code``, ``tr.hysteresis``, ``tr.dead_band``, ``tr.freq_limit``,
       ``tr.search_dwell`` and ``ffe.main_pos``

Modes
-----

The mode, the role and the force select what drives the code. ``freeze`` acts like HOLD on the loop,
pauses the search and, in TRACK_FD, holds the dead band as well.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Condition
     - Behaviour
   * - ``force_en``
     - the code walks to ``force_code`` (shortest way round, a tie of 64 steps goes up) and stays; the phase
       follows the code and the frequency holds; crossings in the master are slips
   * - master, TRAIN
     - coarse search owns the code; the phase follows the code and the frequency holds
   * - TRACK, and TRAIN in the slave
     - Mueller-Muller tracking; the slave's TRAIN is its acquisition on tentative decisions
   * - TRACK_FD
     - full-duplex tracking in both roles (below). The code moves only when the filtered detector error
       leaves the dead band. The master's frequency holds, and the slave's is nudged at each such step
   * - HOLD, or ``freeze``
     - holdover; no loop updates, the frequency holds and still advances the phase

In the master the wrap hysteresis applies only in TRACK without ``freeze``, the one case in which the
loop updates and the code follows the phase without a dead band.

Detector
--------

The FFE decides the symbol of its output y[n] from the FE sample at its main tap p = ``cfg.ffe.main_pos``,
p valid samples before the newest sample in its delay line. An FE sample on ``sample`` during cycle m
becomes tap 0 of an FFE output during m + ``LAT_FFE_PIPE``, and that output's decision reaches the error
bus ``LAT_DFE`` cycles later. So the decision on the error bus during cycle t belongs to the FE sample that
is p valid samples older than the FE sample of cycle t - 6 (``LAT_FFE_PIPE`` + ``LAT_DFE`` = 6).

The unit delays the FE stream by that fixed amount and keeps a 15-deep history that advances on valid
samples only. Pipeline and history are cleared to zero by ``dsp_rst_n``, so after a reset the first p
cursors are zero. The register ``cursor`` takes the tap that p selects in the cycle before, so a new
``main_pos`` reaches it one cycle after the change. During cycle t it holds x[n] and ``det_valid`` is::

    det_valid(t) = err.valid(t) and aligned_valid(t)

where aligned_valid(t) is ``sample.valid`` during t - 6 with no DSP reset in cycles t - 6 to t - 1. The two
are equal when the FFE and the DFE keep the valid contract, and the checker asserts that they are. The
detector error is::

    e[n] = x[n] d[n-1] - x[n-1] d[n]

with d the decision as +1, 0 or -1 (the illegal code 2'b10 counts as 0), and x[n-1], d[n-1] the values of
the previous cycle with ``det_valid``, zero after a reset. e is a 12-bit signed integer in X LSBs, exact.

For a pulse h(t) and random PAM3 data (E[d^2] = 2/3), the mean error at a sampling instant tau after the
symbol start is::

    S(tau) = 2/3 (h(tau + T) - h(tau - T))

which is positive when we sample early. The loop locks where the first pre- and postcursor are equal, which
for a causal channel lies after the pulse peak. With the testbench pulse (t^4 exp(-t/0.3T), peak 128 X)
the slope at lock is about -1.2 X per code, and the lock point is 34 codes after the peak.

Loop filter
-----------

The phase register is 31 bits: a 7-bit code over ``PHASE_FRAC_W`` + ``FREQ_FRAC_W`` = 24 fraction bits. It
is modular and wraps with the code. The frequency ``freq`` is a signed 24-bit (``FREQ_W``) number of phase
LSBs per clock, so one LSB is 2^-24 code per clock (2^-31 UI, 4.66e-4 ppm) and the range is +/-0.5 code
per clock (+/-3906 ppm). With kp = ``kp_shift`` and ki = ``ki_shift`` (0 to 31) the steps are::

    prop = sat31(floor(e * 2^24 / 2^kp))      the proportional step, 2^-kp code per X LSB
    inc  = sat24(floor(e * 2^24 / 2^ki))      the integral step, 2^-ki code per clock per X LSB

where sat31 clips to [-2^30, 2^30 - 1] (+/-64 codes) and sat24 to [-2^23, 2^23 - 1]. The floor is an
arithmetic right shift. Both are registered and are zero in a cycle without an update, and inc is also
zero in the cycle after a TRACK_FD cycle. An update happens
when ``det_valid`` is high and the mode table allows one. The steps take the shifts of the cycle they are
registered in, and they reach the loop in the next cycle whatever its mode. So the step of the last update
before HOLD or ``freeze`` still reaches the phase and the frequency in the first HOLD or frozen cycle, and the
first cycle after HOLD or ``freeze`` has no step. In TRACK_FD that last step is lost, because the freeze holds
the filtered error.

In the next cycle the frequency and the phase take their new values. Let held be the registered flag from
the slew limiter (below), and dev the signed 31-bit value of (phase - pi_code * 2^24) mod 2^31. Outside
TRACK_FD::

    freq  <- 0                                 on cold_start or clear_int
    freq  <- freq                              on force, search or held
    freq  <- clip(freq + inc + nudge)          otherwise
    phase <- code_next * 2^24                  on force, search or cold_start
    phase <- phase + prop - floor(dev / 2^kp)  when held
    phase <- phase + freq + prop               otherwise (mod 2^31)

code_next is the value ``pi_code`` takes at the same edge, centre is the centre of the clip window (below),
and nudge is the slave's frequency nudge of full-duplex tracking, which is zero here unless the cycle before
was a TRACK_FD cycle with a step. TRACK_FD has rules of its own (full-duplex tracking, below), with the same
clear on ``clear_int`` and ``cold_start``. The phase code, phase / 2^24 rounded to the nearest code (a
fraction of one half rounds up), is the target of the slew limiter when the loop owns the code. We round
rather than truncate so that the dead band below is equally wide on both sides.

Frequency limit
~~~~~~~~~~~~~~~

clip(v) limits v to the window [centre - L, centre + L] and to the full range [-2^23, 2^23 - 1], with
L = ``freq_limit`` x 2^17 LSB. For a ``freq_limit`` of 0 only the full range applies. One step of the field
is 61.0 ppm and the default of 4 gives +/-244 ppm (524,288 LSB), a little above the specification's pull-in
range of +/-200 ppm.

The centre is a signed 24-bit register. It is cleared by either reset, by ``cold_start`` and by
``clear_int``. At every other edge it takes the value ``freq`` had during the cycle before that edge if
that cycle was one of these:

- a cycle with ``force_en``;
- a cycle of the master's TRAIN (the search);
- a HOLD cycle;
- a cycle with ``freeze``;
- a TRACK_FD cycle.

It holds in every other cycle, that is in TRACK and in the slave's TRAIN without ``freeze`` or a force,
whether or not that cycle has ``det_valid`` (a master's forward-slip bubble, the 6 cycles after a DSP reset)
and whether or not held is set. The frequency does not integrate in a cycle of the list, so the window of
the first update after HOLD is centred exactly on the frequency of that cycle. After a warm retrain that is
the frequency the loop held from the last link. After a cold start or a ``clear_int`` the window is centred
on 0.

``clear_int`` clears ``freq``, the centre and the slave's pending nudge at the same edge, in both roles, so
``freq`` is 0 from the next cycle until the loop integrates again. It leaves the phase and ``pi_code``
alone. The sequencer decides when it pulses (Start-up sequencer, Retrain). The filtered error and the
dwell count need no clear, because every cycle outside TRACK_FD clears them and ``clear_int`` comes in WAIT
and ECHO_TRAIN, where the loop is in HOLD. Within one training the centre
still follows the frequency through HOLD, so the window can move from one HOLD to the next, but never
across a failure.

The limit guards against a trap that is relative to the far end. While the FFE and the DFE adapt along with
a turning code, gears 1 to 3 can hold the frequency near 240 ppm away from the far end (the code turns by
0.03 code per symbol). A 20 dB burst over the start of a slave's acquisition can drive gear 0 thousands of
ppm off, and the later gears cannot pull it back from there. A wider window leaves such a pull-in at the
limit or in that trap until the next schedule, while the default of 4 lets it pull in during gear 3 (the
figures are in the known issues). Because the window is centred on the held frequency, a warm retrain of a
slave at +200 ppm runs from about -44 to +444 ppm, which is +/-244 ppm around the far end.

The full range is +/-3906 ppm and the slew limit allows 7812 ppm. The detector has one stable zero per
UI, so the loop pulls in from any phase. Pull-in on the gear schedule is tested at +/-200 ppm. Note that
gear 0 can reach the default limit for a few hundred cycles when it starts far from the lock point (the
unit test at +200 ppm does), so a few saturation events during a pull-in are normal.

For a detector slope Kd in X per code the loop gains per clock are Kd 2^-kp and Kd 2^-ki, so the natural
frequency is sqrt(Kd 2^-ki) rad per clock and the damping sqrt(Kd) 2^(ki/2 - kp - 1). The gears below
assume Kd = 1.2.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 14 14 14 24

   * - Gear
     - kp_shift
     - ki_shift
     - Dwell (x 16)
     - Damping
     - f\ :sub:`n` (kHz)
     - Use
   * - 0
     - 6
     - 13
     - 128
     - 0.78
     - 128
     - pull-in from +/-200 ppm
   * - 1
     - 8
     - 16
     - 256
     - 0.55
     - 45
     -
   * - 2
     - 10
     - 20
     - 256
     - 0.55
     - 11
     -
   * - 3
     - 12
     - 24
     - 0
     - 0.55
     - 2.8
     - tracking, and the frequency held for holdover (error below 0.2 ppm)

Loop delay
~~~~~~~~~~

The sample taken at a new code during cycle t is on ``adc_data`` during t + 2 (``LAT_AFE_NOMINAL``), at
the FE output during t + 7, at the FFE main tap p valid samples later, and its decision is on the error bus
during t + 13 + p. The detector error is registered into the steps at the next edge, the phase one edge
later, and the slew limiter updates ``pi_code`` one edge after that. A code change therefore answers its
own effect after 16 + p clocks (19 with the default p = 3). The proportional gain of gear 0 times this
delay is 0.36, well inside the stable range.

Full-duplex tracking
--------------------

In full duplex every code step moves the sampled echo by about -30 dB of the echo, and the echo canceller
needs several thousand symbols to follow it. So in TRACK_FD the code moves only as the far end needs: not
at all for a far end that stands still, in single steps for a slow drift, and in the slave at the rate of
the frequency offset. The master holds its frequency, and the slave corrects its own by a nudge at each
step of the dead band.

In TRACK_FD the phase register becomes a reference that the code follows, and a second register, the
filtered error (``filtered_error`` in the RTL, signed 31 bits), holds the detector error filtered over 2^kp symbols. The
reference advances by ``freq`` in the slave and stands still in the master, and it moves by one code
whenever the filtered error leaves the dead band. A cycle is a TRACK_FD cycle when the mode is TRACK_FD
and the code is not forced. In a TRACK_FD cycle without ``freeze``::

    adv      = freq in the slave, 0 in the master
    level    = round(filtered / 2^24)                                    a half rounds up
    s        = +1 or -1 when a step is due (below), otherwise 0
    phase    <- phase + adv + s * 2^24                                   (mod 2^31)
    filtered <- sat31(filtered + prop - floor(filtered / 2^kp) - s * 2^24)
    freq     <- clip(freq + nudge)                                       in the slave
    freq     <- freq                                                     in the master

prop is the proportional step of the detector error, zero in a cycle without ``det_valid``, and sat31
clips to [-2^30, 2^30 - 1] (+/-64 codes) with a saturation event. The kp of the leak is the ``kp_shift`` of
the cycle before, the shift that prop was scaled with, so that the port does not start a path through the
shifter and the adder. The target of the slew limiter is the phase code as in every other mode, so the code
follows the rounded reference one step per clock.

The filtered error counts in units of 2^-24. The proportional step turns one X LSB of detector error into
2^-kp code, and the leak has the same shift, so the register settles at the mean detector error with one X
LSB as 2^24 and a step takes one code out of it as 2^24 as well. For a lock point that lies x codes from the
code it settles at Kd x.

In the slave, nudge is ``TR_FREQ_NUDGE`` (512 LSB, 0.24 ppm) times the s of the cycle before, and 0 when
the cycle before was not a TRACK_FD cycle. In the master it is always 0. We register it so that the step
decision does not start a path into the frequency adder and its clip, and we zero inc after a TRACK_FD
cycle so that the adder takes one or the other without the mode in its path. Because the centre follows
the frequency in TRACK_FD, only the full range can clip a nudge in practice. A step in the last TRACK_FD
cycle gets its nudge in the next cycle, in TRACK or HOLD alike, unless the frequency holds there (a force,
the search or a held code).

With ``freeze`` a TRACK_FD cycle makes no step and holds the filtered error and the dwell count::

    phase    <- phase + adv                                              (mod 2^31)
    filtered <- filtered
    freq     <- clip(freq + nudge)                                       in the slave

So the master's code stands, and the slave's reference keeps turning the code at ``freq``. A step in the
cycle before the freeze still gets its nudge.

The first TRACK_FD cycle after a cycle of any other kind aligns the registers instead. It sets
phase <- code_next * 2^24 and filtered <- (phase - code_next * 2^24) as a signed 31-bit value, where
code_next is the code that the slew limiter moves to at that edge. The code takes at most that one step,
which TRACK had already asked for, and then stays, and the rest of the phase carries over into the filtered
error. That value is in codes rather than X, but it is normally below half a code and decays with the leak. No step is
due in that cycle, and the frequency holds.

The entry also wins over ``freeze`` in that cycle. The reference still moves to code_next and the rest of the
phase still goes into the filtered error, and from the next cycle the freeze holds that filtered error and a
dwell count of 0 while the slave's reference turns at ``freq``. We chose this order because no later cycle
aligns again. If the freeze won, the master's reference would keep its fraction for the whole of TRACK_FD, and
the checker's entry and zero-fraction assertions would both fail.

Leaving TRACK_FD clears the filtered error and the dwell count,
and the phase goes on from the reference under the rules of the next mode. ``cold_start`` in a TRACK_FD
cycle sets phase <- code_next * 2^24, clears the filtered error, the dwell count and the nudge, and clears
the frequency. ``clear_int`` acts as in every other mode.

Dead band and dwell
~~~~~~~~~~~~~~~~~~~

A step is due in the direction of level in two cases:

- at once, when \|level\| > ``dead_band`` + 1;
- when \|level\| > ``dead_band`` has held on the same side in ``TR_BAND_DWELL`` (4,096) consecutive TRACK_FD
  cycles, counting the cycle of the step.

The dwell count restarts after a step and when level returns into the band or changes side, and the first
TRACK_FD cycle is never counted. With the default ``dead_band`` of 1, the code moves once the filtered error
has stayed at 1.5 X or beyond for 4,096 cycles, or at once at 2.5 X. Each step takes one code out of the
filtered error, so after a step up from 1.5 X it is at 0.5 X, and a step back needs a swing of 2 X (about 2.7 codes at
Kd 0.75).

The dwell is there for the noise. A far end one code away (the partner's holdover limit) gives 0.75 to 0.85 X,
only 0.65 to 0.75 X inside the threshold. The filtered detector noise below is at most 0.1 X in the model, but
we design for 0.3 X, three times the noisiest profile, to cover the echo residue and the equalizer adaptation
of full duplex that the model run leaves out. At 0.3 X and without the dwell, a stand-alone model of these
equations (white noise, loop delay of 20 cycles) moved the code within 1e5 symbols in 13 of 20 seeds at Kd
0.75 and in 17 of 20 at Kd 0.85. With the dwell of 4,096 it moved in 1 and 3 of 100 seeds at 0.3 X, and in
none of 100 at 0.2 X. A dwell of 2,048 left 5 and 10 of 100 at 0.3 X.

Phase error bound
~~~~~~~~~~~~~~~~~

For a lock point that moves at r codes per symbol relative to the reference, the sampling phase stays
within::

    (dead_band + 1/2) / Kd + r 2^kp + min(r TR_BAND_DWELL, 1 / Kd) + 2 sigma / Kd        codes

of the lock point, in the mean over every block of 5,000 symbols. The first term is the band, the second the
lag of the filter and the third the dwell, which never costs more than the one code of the immediate
threshold. The last term is the noise, with sigma the profile's filtered noise from the table below. A step
needs 4,096 cycles in a row beyond the band, and noise that is correlated over about that time delays it
until the mean is up to about 2 sigma past the threshold. For the master r is the rate of the round trip.
For the slave it is the far-end frequency minus ``freq`` (1 ppm is 1.28e-4 code per symbol), and the
slave's bound is one code larger, because its reference moves the code in whole steps of its own.

This is the one statement of the bound, and the drift tests take it from here with Kd = 0.75, kp = 12 and
the sigma of the profile they run on. On ``len07_con4`` (sigma 0.097 X, so 0.26 code of noise term) it
gives:

.. list-table::
   :header-rows: 1
   :widths: 48 26 26

   * - Case
     - r (code per symbol)
     - Bound (codes)
   * - master, wander of 4 codes over 1e5 symbols (``drift-wander``)
     - 2.51e-4
     - 4.32
   * - master, drift of 0.05 ppm (``drift-slow``)
     - 6.4e-6
     - 2.31
   * - slave, ``freq`` within one nudge (0.24 ppm) of the far end
     - 3.05e-5
     - 3.51
   * - slave, far end changed by 2 ppm after gear 3, until the nudges take it up
     - 2.56e-4
     - 5.36

In a stand-alone model of these equations (linear detector, white noise scaled to the filtered noise, loop
delay of 16 cycles) ``drift-wander`` gave 3.41 to 3.58 codes at Kd 0.77 and 3.33 to 3.56 at Kd 0.79 with
0.097 X, and 3.53 to 3.64 at Kd 0.75 with 0.1 X (4 seeds each). The drift of 0.05 ppm gave 2.03 to 2.22 codes at Kd 0.75 with 0.1 X and 1.98 to
2.10 at Kd 0.79 with 0.097 X (6 seeds of 1e6 symbols each), where the bound without the noise term was 2.05.
For the slave at Kd 0.75 and 0.1 X, 0.24 ppm off
gave 2.00 to 2.71 codes at 0 and +200 ppm, and 2 ppm after gear 3 gave 3.51 to 3.81 (3 seeds each).

The rule a test checks for a far end that stands still is this. A master whose round trip stands one code
from its code makes no code change in 1e5 symbols of window 4 with the default settings, on every profile.
The same holds for a slave at 0 ppm whose ``freq`` is within 0.01 ppm of the far end.

Detector noise
~~~~~~~~~~~~~~

The slope Kd at the lock point depends on the pulse shape, and the filtered detector noise is the standard
deviation of the detector error after the filter of 2^12 symbols. Both come from the NumPy model. The slope
is taken at the lock point and AGC gain of each profile. The noise comes from the slave at its lock point at
0 ppm, with fixed ideal coefficients and the far end alone (the profile's noise and crosstalk, no echo), over
110,000 symbols with the code held. It is sqrt(2^-13 S), where S is the sum of the error's autocovariance up
to lag 256.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Pulse
     - Kd (X per code)
     - Raw error (X rms)
     - Filtered noise (X)
   * - ``len01_con2``
     - 0.84 to 0.85
     - 6.8
     - 0.029
   * - ``len03_con3``
     - 0.84 to 0.85
     - 12.3
     - 0.047
   * - ``len05_con2``
     - 0.75
     - 8.9
     - 0.046
   * - ``len07_con4``
     - 0.79 (0.77 measured)
     - 12.9
     - 0.097
   * - ``len10_con3``
     - 0.75
     - 16.3
     - 0.061
   * - ``len12_con2``
     - 0.84 to 0.85
     - 18.9
     - 0.070
   * - ``len15_con3``
     - 0.80
     - 26.3
     - 0.091
   * - ``len15_con4``
     - 0.80
     - 28.3
     - 0.096
   * - unit testbench pulse
     - 1.2
     -
     -

Because the slope varies by only +/-6 % over the profiles, we set the band for the flattest one rather
than estimate the slope in the loop, which would need a divide or a calibration step. The noisiest profile
is ``len07_con4``, where much of the error is ISI that varies slowly with the data.

The slave
~~~~~~~~~

The slave enters TRACK_FD with ``freq`` at its gear-3 estimate, and the reference then turns the code at
the far end's rate, one step every 1 / (1.28e-4 \|ppm\|) symbols (39 at 200 ppm). The dead band corrects
only what the estimate misses. A slave at +/-200 ppm makes 2,560 steps per 1e5 symbols.

The frequency does not integrate the detector error in TRACK_FD, because the code cannot show a mean error
that is smaller than the band. An integrator behind the dead band keeps integrating that residual error, and
the loop then limit-cycles between the band edges. With the integrator left on at ``ki_shift`` 24, the
stand-alone model of a slave at 0 ppm with its lock point 0.3 code off swung the frequency by up to 3.6 ppm
and moved the code 393 times in 2e6 symbols (0.1 X of noise), where the held frequency moved it not at all.
Advancing the phase by ``freq`` with the leak toward the integer code does not work either, because the leak
then cancels ``freq`` and the filtered error settles 2^kp ``freq`` away (105 codes at 200 ppm). That is why
the leak pulls toward the reference, which carries the frequency.

The gear-3 estimate can still be off, by far more than the 0.2 ppm that gear 3 is meant to leave when a
burst disturbed the pull-in (tens of ppm, see the known issues), and the far end's crystal can
change after gear 3. So every step of the dead band also nudges ``freq`` by ``TR_FREQ_NUDGE`` in the step's
direction, one cycle later. A step is one code of phase that the reference missed, so the nudges move
``freq`` toward the far end at 512 / 2^24 of the error per symbol, a time constant of 2^24 /
``TR_FREQ_NUDGE`` = 32,768 symbols. A frequency within one nudge of the far end makes steps so rarely that
it stays there, and an exact estimate makes none, so a still far end sees no code change. A far end within
0.01 ppm of ``freq`` moves the lock point by 0.13 code in 1e5 symbols.

In the stand-alone model (Kd 0.75, 0.1 X) the nudges took an error of 28.6 ppm below 1 ppm in 94,000 symbols
and below 0.2 ppm in 131,000, with 120 steps. A far end that changed by 2 ppm after gear 3 was followed to
within 0.15 ppm with 9 or 10 steps, and the worst block mean was 3.51 to 3.81 codes (2.05 to 2.25 after the
first 1e5 symbols). With 256 the same cases needed 300,000 symbols and 17 steps. A slave whose ``freq`` was
0.01 ppm off a still far end made no step in 1e5 symbols at 0.3 X (4 seeds).
While the 28.6 ppm error settled, the worst block mean was 18.3 to 18.6 codes (the bound with r = 3.66e-3 is
19.6), and after 150,000 symbols it was 1.2 to 1.4 codes.

The master's frequency holds in TRACK_FD. Its round trip has no frequency of its own, and a nudge there
would only turn the code away from the trained echo.

A correction against the frequency would step the code back between two steps of the reference. The one-way
rule of the slew limiter holds the code instead until the reference catches up, which drops one step of the
reference. So above 30.5 ppm every step of the slave goes in the direction of ``freq``. Below it, an
estimate that is off by d ppm costs about 26 d steps back and forth per 1e5 symbols (one pair of a
reference step and a correction every 1 / (1.28e-4 d) symbols). The model gave 4 such steps at 0 ppm for
d = 0.2 and none for d = 0.01.

Slew limiter
------------

The slew limiter moves ``pi_code`` by at most one step per clock toward its target. Let distance =
(target - ``pi_code``) mod 128. Normally it goes up for a distance of 1 to 64 and down for 65 to 127, and
the magnitude is the distance or 128 minus it. During the coarse search it walks the straight way and
never crosses the wrap. The code holds instead of moving when either rule applies:

- wrap hysteresis: master in TRACK without ``freeze``, the step would cross 127/0, and magnitude <=
  ``hysteresis``;
- one way: slave in TRACK_FD, \|``freq``\| >= 2^16 LSB (``TR_ONE_WAY_FREQ``, 30.5 ppm), and the step
  would go against the sign of ``freq``.

The flag held is set for one cycle after a cycle in which the code wanted to move and a rule kept it.
Outside TRACK_FD, while held, the phase leaks toward the code with the time constant of the proportional
gain, so the loop does not wind up against a held code. The phase then settles at the mean detector error
away from the code (in codes per X LSB, because the leak and the proportional step use the same shift),
filtered with a time constant of 2^kp symbols (4,096 at gear 3). In TRACK_FD held has no effect.

Wrap hysteresis
~~~~~~~~~~~~~~~

In TRACK the code follows the phase without a dead band, so a lock point on the wrap would dither across
it and slip every few hundred symbols. There the hysteresis holds the code at 127 or 0 until the phase is
more than ``hysteresis`` codes beyond (default 3). It is off in every other mode:

- In TRACK_FD the dead band already guards the wrap, and a crossing is one step like any other. A
  hysteresis there would hold the code at the wrap and then let it walk several codes at once, each of them
  about -30 dB of the echo.
- In HOLD and ``freeze`` the loop makes no updates, so nothing can dither.

The price is one slip when the master leaves window 2. While the code is held, the phase settles at Kd x
codes beyond the code for a lock point x codes beyond the wrap, so the code is held for every lock point up
to (``hysteresis`` + 1/2) / Kd codes beyond. With the default of 3 that is 4.67 codes at Kd 0.75, 4.12 codes
at Kd 0.85 and 2.92 codes at Kd 1.2. A lock point further out crosses in window 2 itself and slips there. At
the start of window 3 (HOLD) a held code walks to the phase code, k = round(Kd x) <= ``hysteresis`` codes in
as many clocks, and slips once. The master then trains its echo at the new code in window 3. In window 4 the
rest of the offset, x - k codes, gives a filtered error Kd x - Kd k, which lies within (1 - Kd) k +/- 1/2 X.
With a hysteresis of 3 the worst case is 1.25 X at Kd 0.75, 0.25 X inside the 1.5 X of the default dead
band, and for Kd above 1 the error only shrinks, so the code does not step away from the trained echo.

A hysteresis of 4 would leave up to 1.5 X. Take Kd 0.75 and a lock point 5.9 codes beyond with 0.1 X of
filtered noise. The phase settles at 4.43 codes, so a hysteresis of 4 holds the code at 127, window 3 walks
4 codes to code 3, and in window 4 the mean error of 1.43 X stays above the band for 4,096 cycles and steps
the code to 4. With the default of 3 the same lock point is not held, because 4.43 rounds beyond 3, so the
code crosses in window 2 and settles at code 5, and window 3 has nothing to walk. A hysteresis of 8 would
hold lock points up to 11.3 codes beyond at Kd 0.75 and leave up to 2.5 X.

We prefer this to the other choices. Keeping the hysteresis in TRACK_FD would bring back the multi-code walk
at every crossing, and keeping it in HOLD would carry the offset into window 4. Values of ``hysteresis``
above 63 are not supported.

Slips
~~~~~

In the master a step from 127 to 0 is a forward slip and a step from 0 to 127 a backward slip.
``slip_fwd`` or ``slip_bwd`` is high for the one cycle in which ``pi_code`` first shows the wrapped code,
and only if ``role_master`` was high in the cycle before. Every crossing in the master is a slip, including
the crossings of a forced walk. In the slave a wrap is an ordinary step and no slip is reported. The slip
logic keeps no state beyond these pulses and the held flag.

Holdover
--------

In HOLD, or with ``freeze`` outside TRACK_FD, the loop makes no updates and the frequency holds, but the
phase keeps advancing by it every clock, so the code keeps ramping. In TRACK_FD with ``freeze`` the filtered
error and the dwell count hold and no step is made, so the master's code stands and the slave's reference
keeps turning the code at ``freq``.

At gear 3 the unit test measures the frequency within 0.01 ppm of the far-end offset, and 20,000 symbols of
holdover at +200 ppm drift by less than one code.

Coarse search
-------------

The master searches 16 phases, codes 4, 12, ..., 124, in rising order. The code first walks to code 4 the
straight way, so the search never slips. If ``pi_code`` first shows a phase during cycle c, the sample
taken then reaches the FE output during c + 7 (``LAT_AFE_NOMINAL`` + ``LAT_FE``), and we add x^2 of the
first ``search_dwell`` valid FE samples from cycle c + 8 on into a 32-bit energy that saturates (a dwell
of 0 counts one sample). The phase with the
largest energy wins, the lower phase on a tie. After phase 124 the code walks straight to the winner, and
``search_done`` pulses in the cycle after ``pi_code`` reaches it. The code then stays until the mode changes.

The criterion is the received energy E(tau) = 2/3 sum_k h(tau + kT)^2 plus noise. It favours the pulse peak
and needs a constant gain, so the sequencer holds the AGC in SEARCH. Leaving TRAIN, a force or a role change
aborts the search, and it starts again from the first phase on the next entry. ``freeze`` pauses it. A
search takes 16 (``search_dwell`` + 11) cycles plus the walks, at most 124 + 120 + 120 cycles.

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 14 24

   * - Event
     - ``pi_code``
     - Phase
     - ``freq``
     - Other state
   * - ``rst_n`` low
     - loads 0
     - 0
     - 0
     - cleared, centre 0
   * - ``dsp_rst_n`` low
     - holds
     - ``pi_code`` * 2^24
     - 0
     - cleared, centre 0
   * - ``cold_start``
     - moves on
     - code_next * 2^24
     - 0
     - centre 0, filtered error, dwell count and nudge 0, pending move against a held code dropped

``pi_code`` is never loaded in a soft reset, so the PHY clock generation only sees the jump from the block
reset. The unit accepts a sample and a decision in the first cycle after either reset. ``sat_event`` is high
for one cycle for every clock in which a step, the frequency (at its window or its full range), the
filtered error or the search energy saturated. For a step it comes two cycles after the detector error, and
for the others in the cycle that shows the clipped value. The integral step counts only outside TRACK_FD,
because in TRACK_FD inc is 0 whatever the error.

``force_en`` itself never raises ``sat_event``, because every 7-bit ``force_code`` is a valid target and
nothing is clamped. While the code is forced the loop makes no steps, the frequency holds and the search is
off, so ``sat_event`` stays low from the third forced cycle on. Only a step taken just before the force can
still show its event in the first two.

Checker
-------

``dfy_timing_recovery_chk`` asserts that ``pi_code`` moves at most one step per clock modulo 128 outside
``rst_n`` and holds during a soft reset; that slips come only in the master, exactly on the 127/0 crossings
and never together; that ``err.valid`` follows the FE valid by ``LAT_FFE_PIPE`` + ``LAT_DFE`` cycles and the
cursor equals the sample that ``main_pos`` of the cycle before selects (``a_align_cursor``); that the
steps equal the saturated shift of the detector error, the integral step outside TRACK_FD only; that the frequency stays inside its window around the centre (or its full range)
and the search energy saturates instead of wrapping; and that ``sat_event`` stays low from the third cycle of
a force. For full-duplex tracking it asserts that the master's frequency does not move in a TRACK_FD cycle
without ``clear_int`` or ``cold_start``, and that the slave's moves there only by ``TR_FREQ_NUDGE`` in the
direction of the step of the cycle before; that with ``freeze`` the filtered error and the dwell count hold
and no step is made; that the centre follows the frequency exactly in the cycles listed above and that
``clear_int`` and ``cold_start`` leave the frequency and the centre at 0; that a step of the reference comes
only with level beyond the band (at once only beyond ``dead_band`` + 1); that the first TRACK_FD cycle loads
the reference with the code of the same edge, also under ``freeze``; that the master's reference keeps a zero
fraction in TRACK_FD; and that the slave's code never steps against the sign of a frequency of 2^16 LSB or
more in TRACK_FD.

Size
----

The unit has about 565 flip-flops (its cell count from ``make synth`` is in the README). The detector
pipeline and history take about 200 flip-flops and the search energies 64. Full-duplex tracking adds 77
flip-flops (the filtered error, the clip centre, the dwell count, the registered shift, the clip event of
the filtered error and the two nudge flags) and about 1,600 cells, most of them in the adders and clips of
the filtered error and of the clip window. The longest path runs from ``kp_shift`` through the leak shift of
the held code and the phase adder.

Verification
------------

``make test-tr`` builds ``dv/tr/dfy_tr_tb.sv`` with the checker bound and runs it from random initial state.
The testbench has its own far end (a gamma pulse, PAM3 symbols on their own crystal, 4 X of noise), samples it
at the instant that ``pi_code`` and the role give (the slave accumulates code steps into its clock phase,
the master samples ``pi_code``/128 UI after the edge and drops the sample after a forward slip), delays it by
``LAT_AFE_NOMINAL`` + ``LAT_FE``, and puts ideal decisions on the error bus with the FFE and DFE latency.
Expected values come from its own model of the pulse. It also fails on any ``pi_code`` step larger than one
outside ``rst_n``, on a move in soft reset, and on a slip off a master crossing.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Test
     - Check
     - Result
   * - Detector S-curve, 32 forced codes
     - every point within 1 + 4 sigma of the model, zero crossing within 1.5 codes
     - zero at code 98.08, model 98.01
   * - Slave at +200 ppm, 600,000 symbols
     - pull-in on the gear schedule, phase error below 8 codes, mean frequency within 0.1 ppm, wrap count
     - peak 0.75 codes, 120 wraps
   * - Slave at -200 ppm, 600,000 symbols
     - same
     - peak 0.85 codes, 120 wraps
   * - Freeze and HOLD, 20,000 symbols each
     - frequency unchanged, phase error below 8 codes
     - peak 0.82 and 1.07 codes
   * - ``clear_int`` in the slave with the centre on the frequency held in HOLD, ``cold_start``
     - ``clear_int`` leaves the frequency and the centre at 0; ``cold_start`` clears the frequency and
       the phase fraction; lock regained
     - 0 and 0 after -429,620 LSB held, pass
   * - Soft reset, forces at 1, 40, 64, 100, soft reset within a forced walk, block reset, at +200 ppm
     - code held in soft reset, forces reached and held, lock regained
     - peak 0.79 codes after lock
   * - Master search, dwell 4096
     - model energy of the choice at least 95 % of the best, one ``search_done``, no slip
     - code 100, model best 100
   * - Forced crossings
     - master two forward and one backward slip, slave none
     - pass
   * - Master on the wrap, hysteresis 0 and the default of 3
     - slips without hysteresis, none with it
     - 158 and 0 slips in 40,000 symbols
   * - Master on the wrap in TRACK_FD; lock point 3 codes from 127 held at 127 in TRACK with hysteresis
       4, then HOLD with ``clear_int``
     - at most one slip in TRACK_FD; in HOLD one forward slip, a frequency of 0 and code 3 (a walk of
       round(3 Kd) = 4 codes, within the 0 to 3 that the hysteresis allows)
     - 0 slips in 40,000 symbols; code 3 after one slip
   * - Master with 2 ppm drift, TRACK and TRACK_FD, ``dead_band`` 2
     - TRACK_FD follows the drift in single steps, phase error below 6 codes
     - 374 and 9 code changes (drift 10.2 codes), peak 3.96 codes
   * - Master in TRACK_FD, round trip still 0.3 code off the code for 300,000 symbols
     - frequency unchanged, no code change, no saturation event
     - pass; filtered error 0.365 X (model 0.37), sigma 0.073 X
   * - Master in TRACK_FD, round trip 0.7 code off (0.84 X, what one code gives on the steepest profile),
       1e5 symbols with three times the noise
     - no code change
     - 0 changes, filtered error 0.877 X, sigma 0.171 X
   * - Soft reset and block reset in the master's TRACK_FD, then 20,000 and 60,000 symbols
     - soft reset holds the code and clears ``freq``, the centre and the filtered error, no code change
       after it; block
       reset loads 0 and the code walks back to within (``dead_band`` + 1/2) / Kd + 1 codes
     - 0 changes; code 99, 0.30 codes off after the walk
   * - Slave in TRACK_FD at 0, +200 and -200 ppm after acquisition, 1e5 symbols each, then at +/-200 ppm
       a far end that jumps 3 codes against the frequency, 20,000 symbols
     - 0 ppm: at most 2 (12.8 \|d\| + 1) code changes for a frequency d ppm off; +/-200 ppm: 2,560 +/- 8
       steps, all in the direction of ``freq``; worst 5,000-symbol phase error within the slave's bound;
       after the jump no step against ``freq`` and 3 steps fewer (+/- 2)
     - 3 changes (d = 0.245); 2,559 steps down (d = -0.100) and 2,560 up (d = 0.094), none the other
       way; 1.54, 1.37 and 1.27 codes; after the jump 509 and 509 steps against 509
   * - Window after a frequency held at +200 ppm, integrator alone (``kp_shift`` 31, ``ki_shift`` 12)
     - frequency reaches the centre +/- the limit and never leaves it, with saturation events; after
       the slave's ``clear_int`` the frequency is 0 and the same holds around 0
     - -951,458 to 97,118 LSB around -427,170; -524,288 to 225,280 LSB around 0
   * - Saturation
     - none after gear 0, events with both shifts at 0, the filtered error clips with an event in TRACK_FD
       at
       ``kp_shift`` 1 under 300 X of noise, the integrator alone stops exactly at the default limit and at
       the full range for ``freq_limit`` 0
     - 692 events in gear 0 (the pull-ins at +/-200 ppm and after the slave's ``clear_int``), none
       later; 63 clips; peaks 524,288 and 8,388,608 LSB
   * - Freeze in TRACK_FD: master with its lock point 2.0 / Kd codes off (a filtered error of 2.0 X, level
       2), frozen for 20,000 cycles once the testbench's own count of cycles beyond the band reaches
       2,000; slave at +200 ppm, 20,000 cycles
     - master: dwell count 2,000 at the freeze, no code change, filtered error, dwell count and frequency
       unchanged; the level stays beyond the band after the release and the code steps exactly 4,096 -
       2,000 + 1 cycles after it (the step in the 2,096th cycle, shown by the code two edges later);
       slave: frequency and filtered error unchanged, the code turns at ``freq`` (+/- 1)
     - 0 changes, step 2,097 cycles after the release; 512 steps down against 512.0
   * - Freeze in the first TRACK_FD cycle, master at 0 ppm and slave at +200 ppm, 5,000 frozen cycles,
       then 20,000 cycles
     - reference on the code of the entry edge, filtered error equal to the rest of the phase, dwell
       count 0; under the freeze all three held (the slave's reference advanced by exactly 5,000
       ``freq``) and the frequency unchanged; after the release the master's reference has no fraction
       and its code stands
     - rest -0.48 and +0.39 code; 0 and 128 steps (128.0 from ``freq``); master 0 changes
   * - Slave acquired at -228.6 ppm, far end then at -200 ppm in TRACK_FD for 250,000 symbols, then
       2 ppm faster for 200,000
     - frequency within 0.2 ppm of the far end by 200,000 symbols, worst block mean over the last 100,000
       within the slave's bound; after the change within 0.3 ppm by 150,000 symbols
     - within 0.2 ppm from symbol 153,145 (-0.031 ppm at the end); 2 ppm followed from symbol 66,379
       (-0.176 ppm at the end)
   * - Slave at +20 ppm entering TRACK_FD 400 times, at every offset to its TRACK steps
     - no step back within 60 cycles of an entry
     - 0 of 400
   * - Master, then slave, at 0 ppm in TRACK_FD with ``kp_shift`` 12 and ``ki_shift`` 2 to 8, 2,000
       cycles each
     - the integral step clamps, and no saturation event
     - 6,924 and 6,959 clamps, 0 events
   * - Slave locked at 0 ppm, loop in HOLD, ``main_pos`` moved to 5, 0, 14 and 1 and back to 3, 40
       cycles each, then TRACK
     - checker's cursor alignment holds, lock regained
     - peak 0.01 codes after lock

The run covers 3.98 million cycles and 1,389 wraps with the checker bound, in about 30 s of CPU time.

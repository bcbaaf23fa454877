Design review
=============

The plan was reviewed before any RTL by reviewers who had only the requirements and the plan. They worked
concrete cases through it and reported the faults they could show. A second reading of the plan added the
cases R2-1 and R2-2. When the first build missed ERLE at two coupling corners, the echo tail section, the
narrower chain and the output slip correction were reviewed the same way by one reviewer who had the
requirements and the landed echo canceller (DR-13 to DR-16). The rules that changed after that were reviewed
the same way by one reviewer with the requirements and the plan (DR-18 to DR-20). They are the normalized step
of the tail gain, the training wander floor of DR-17, the echo tracking gears at shift 11, the FFE and DFE
gear rows, and the sequencer's WAIT rule after a retrain with the delayed ``tx_settled`` term of
``far_present``. The error bound and step floor of the tail gain (DR-21), which came from simulation, and
the timing rules DR-22 to DR-24, which came from measurements on the channel profiles, were made after that
review. They were reviewed later, together with the leakage rule of the tail gain (DR-20) and the symmetric
rounding of the shared loop step, by one reviewer with the requirements and the specification (DR-25 to
DR-34). The full-duplex tracking and warm-start rules that fixed DR-25 to DR-28 were then reviewed the same
way, by one reviewer with the requirements and the specification and a cycle model of the timing equations
(DR-35 to DR-44). The rules that fixed those (the slave's nudge, the reload on ACQ_TIMEOUT, freeze holding the
dead band, the hysteresis of 3 and the aligned entry) were reviewed once more by one reviewer with the
requirements, the specification and the reference model, who worked the cases in the timing model
(DR-45 to DR-51). DR-45 to DR-48 are open. Their fixes are proposals, not yet made in RTL or
specification, and they are listed in the known issues. DR-49 to DR-51 needed no RTL change and are fixed in
the tests, the reference model and the timing recovery document. The rules for a failed training (the
frequency cleared in both roles after every failure, the MSE flags formed from the preset, the cold start
decided by training starts only and the far-end hold-off restarted by the transmitter) and the new schedule
needs were reviewed the same way by one reviewer with the requirements and the specification (DR-52 to
DR-57). DR-53 and DR-55 are open with proposed fixes and listed in the known issues. DR-54 is fixed. The
two head windows of the echo slip correction and the hold-off of ``echo_quiet`` that fixed DR-54 were reviewed
the same way by one reviewer with the specification, who ran cycle models of both (DR-58 to DR-60). The model of
the slip correction at 80 taps found no counterexample to the document's three claims over 540 random walks
of 6,000 cycles with 364,820 slips and forces, leak-like changes and restarts. DR-59 and DR-60 are open and
listed in the known issues.

The transmit density and ``echo_fed`` that answer DR-59 and DR-60 were reviewed the same way by one reviewer
with the specification, who ran a cycle model of the energy and density averages, the hold-off,
``echo_quiet``, ``far_present`` and the window rules, with the echo and wander loops frozen (DR-61 to
DR-64). The model reproduced DR-59 and DR-60 with the old rule. With the new rule no single-tap echo failed
in 146,160 systematic runs of zero runs, alone and repeated, at every shift from 0 to 15 (the old rule failed
63,845 of them), nor in 10,897 random runs of zero runs, sparse stretches, stops and window entries (the old
rule failed 3,320). A lowered shift failed 63 of 817 single-tap runs (DR-62). Echoes of more than one tap
failed in 4,753 of 19,708 random runs, and about as often without the injected pattern (4,638), so the zero
runs are not their cause. DR-61 is partly fixed and DR-64 fixed, as their rows say. DR-62 and DR-63 are
open and listed in the known issues.

Every other fix is part of the specification. The last column names the test or run that covers the case,
and says so plainly where that test is not written yet. The runs of ``make accept`` that it names have not
been run on this tree (known issues).

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A Mueller-Muller detector on the slicer input reads h[1] - b1 - h[-1]. The DFE nulls h[1] and the FFE
       nulls h[-1], so the detector loses 20 to 30 dB of gain and its lock point moves with FFE adaptation.
     - high
     - The detector runs on the front-end output (the FFE input) and is correlated with the final decisions,
       delayed through the FFE main tap and pipeline.
     - ``test-tr`` (S-curve on a known pulse). ``test-top-ppm`` (slave at +/-200 ppm for 1e5 symbols, lock
       point within one code of the model's Mueller-Muller prediction). ``ppm-p200`` and ``ppm-m200`` in
       ``make accept`` make the same check over 1e6 symbols.
   * - DR-2
     - An integer-UI phase accumulator saturates or wraps after enough slave wraps at +200 ppm.
     - high
     - Modular phase register (7-bit code plus fraction). The checker allows one code step per clock modulo 128.
     - ``test-tr`` (hundreds of wraps with the slew assertion). ``test-top-ppm`` (about 25 net wraps in each
       direction in 1e5 symbols, about 200 in the 1e6-symbol runs of ``make accept``, zero symbol errors).
       ``formal-tr_slew`` (one step per clock modulo 128).
   * - DR-3
     - A soft reset or a PI force loads ``pi_code`` in one cycle. In the slave a 40-code jump makes one clock
       period about 10.3 ns.
     - high
     - Soft reset holds the code and forces walk one step per clock. Only ``rst_n`` loads the code.
     - ``test-tr`` (soft reset and forces at codes 1, 40, 64 and 100). ``test-top-reset`` (``pi_force`` and
       soft reset with the slave clock generator failing on any short period). ``formal-tr_slew``.
   * - DR-4
     - A bulk-delay step per master wrap is wrong one revolution later, and the in-flight partial sums keep the
       old alignment.
     - high
     - Fixed bulk delay with one tap of margin. Every slip shifts the taps by one and realigns the transposed
       chain in the slip cycle.
     - ``test-ec`` (estimate equals a direct-form reference across forward and backward slips).
       ``test-top-slip`` (two net revolutions each way, taps shifted as specified, no symbol lost).
   * - DR-5
     - The coupling high-pass leaves echo energy beyond tap 80 at 29 to 35 dB below the echo, which caps ERLE
       below 40 dB, and a wander loop driven from the slicer before the FFE is too slow to remove it.
     - high
     - Baseline-wander loop with a training mode on the echo residual and a tracking mode at the slicer input.
       ERLE counts canceller plus wander correction against all of the applied echo.
     - ``test-top-echo`` and ``test-top-erle`` (ERLE of canceller, tail section and wander correction against
       the whole applied echo on every profile in both roles). Long same-symbol runs: ``test-top-corner``
       (``wander_runs``).
   * - DR-6
     - In transposed form a coefficient change at tap k reaches the output k clocks later, so the echo loop
       delay is about 83 (training) or 95 (tracking) and large steps diverge.
     - medium
     - Each transposed loop's delay is stated as alignment delay plus last tap, and its gear table is capped
       for that delay at the largest gain in its path. The echo tracking gears sit at that cap (shift 11),
       because a master code step moves the echo by about -30 dB and the gain in use is far below the
       largest.
     - ``test-ec`` (top gear at the largest gain converges without saturation). ``drift-crossing`` in
       ``test-top-drift`` (taps follow a 2 ppm drift across the wrap). Its ERLE after the forward slip
       misses 40 dB by 0.4 dB (known issues).
   * - DR-7
     - The slave drifts in holdover while the master searches its phase, so the master's echo is trained at a
       phase it later leaves. Dither between two codes makes the canceller chase two responses.
     - medium
     - The slave steps its timing gear down before holdover. The master clears its integrator at window 3,
       applies a dead band in full duplex and starts the echo canceller on a re-convergence gear.
     - ``test-top-cold`` (master start-up: code changes per 1e5 symbols, SNR in window 4).
       ``test-top-holdover`` (the partner's holdover error at its limit of one code on ``len07_con4`` and
       ``len15_con4``: SNR, ERLE and code changes in window 4 met).
   * - DR-8
     - Echo leakage keeps running while the local transmitter is off and decays trained taps by up to 26 % over
       a 30k-symbol window.
     - medium
     - Echo updates and leakage are gated by the local-transmit activity flag.
     - ``test-ec`` (taps unchanged over a long transmit-off window).
   * - DR-9
     - A slave locked at +200 ppm retrains as master with its integrator kept, and the retrain loops forever.
     - medium
     - A role change at retrain is a cold start of the timing integrator, phase, slip state and echo taps.
     - ``test-top-role`` (a slave at +200 and -200 ppm loses the link and restarts as master: cold start
       of timing, phase, slips and echo taps, no training failure, link back within the cold-start budget).
   * - DR-10
     - During soft reset a force, snapshot or retrain request is accepted and silently lost, and holding
       ``pready`` low instead would deadlock software.
     - medium
     - Accesses whose target is in soft reset complete with ``pslverr``. The bank's own registers answer
       normally.
     - ``test-top-reset`` (every pslverr case during soft reset and an access in the first cycle after it).
       ``formal-regs`` (nothing leaves the bank in soft reset).
   * - DR-11
     - One echo tap is 530 to 740 cells, so the block is 60k to 90k cells and no reduced build exists for
       layout.
     - medium
     - Tap counts are top-level parameters with defaults from ``dfy_pkg``. ``make synth`` times the full
       size. No top the parameters allow comes near 40,000 cells, so ``make pnr`` lays out the units one at a
       time from the same sources and constraints, and synthesizes the reduced top (16 echo and 8 FFE taps)
       only for its gate-level checks.
     - ``make lint`` (reduced build). ``make synth`` (cells per unit, listed in the known issues).
       ``make pnr`` (only the DFE and slicer is signed off, the other units are in the known issues).
   * - DR-12
     - The latency budget left out the FFE main-tap position p, understating four loop delays by 4 to 8 clocks.
     - low
     - p is part of the FFE latency in ``dfy_pkg``.
     - The latency assertions of the front end and FFE checkers (``a_valid_latency``, ``a_data_latency``,
       ``a_residual_latency``, ``a_sample_latency``) and the alignment assertions that include p:
       ``a_regressor_aligned`` and ``a_tail_regressor_aligned`` in ``dfy_echo_canceller_chk``, and
       ``a_align_cursor`` in ``dfy_timing_recovery_chk``. ``test-ec`` (``ec_track`` at p = 15).
   * - DR-13
     - A tail gain adapted on the lag-80 symbol with the taps' gears diverges at the 4 kHz corner, because its
       error reaches the output with a power gain of 1/(1 - a^2), about 1,330.
     - high
     - g adapts on the filtered regressor u, the product is pipelined outside the recursion, and its step is
       capped from the pole. Simulation then showed that the cap on the mean of u^2 is not enough, because u
       changes far more slowly than g's loop delay; the step is now also normalized to the present u (see the
       echo canceller document, tail gain update).
     - ``test-ec`` (``ec_tail``: g at the 4 kHz and 400 kHz corners, no saturation). ``test-top-erle`` (ERLE
       on all eight profiles in both roles).
   * - DR-14
     - Rounding g to the chain's step adds noise 16.6 times that of the whole chain at 4 kHz, and a truncated
       shift-and-add state never decays, so it leaves an offset when the transmitter stops.
     - high
     - t comes from g's full accumulator, u keeps 12 fraction bits, and the shifted terms round so that u
       decays to exactly zero.
     - ``test-ec`` (``ec_tail_decay``: u reaches zero and the estimate returns to the taps' direct form).
       ``test-top-erle`` at 4 kHz.
   * - DR-15
     - An adapted pole needs a multiply in a one-clock loop and can cross one, and in tracking the wander loop
       removes the error that would drive it.
     - high
     - The pole is a register, 1 - 2^-K1 +/- 2^-K2 with K2 > K1, derived by software from the corner.
     - ``test-top-erle`` (three cases with the real corner 20 % off) and ``make accept`` (every profile 20 %
       above and below).
   * - DR-16
     - Loading the new last tap from g at a backward slip leaves the 79 estimates in flight without g's term,
       and an opposite slip inside the window shifts a pending correction by one lag.
     - medium
     - One correction unit at the output keeps a term for each direction and stays exact when they overlap.
     - ``test-ec`` (``ec_slip_overlap``: every estimate equals the direct form across a forward slip followed by
       a backward slip 2, 5 and 40 clocks later, and the reverse).
   * - DR-17
     - In echo training the wander loop's corner is about 165 times the 4 kHz coupling corner, and the loop
       removes the slow error that drives the tail gain. g settles off the applied tail (taps and tail -20.2
       dB from the applied echo against -35 dB, and -29 to -34 dB at 8 and 20 kHz).
     - high
     - While the tail section is on, the training wander shift has a floor of K1 - 2, so its corner stays
       within 1.7 to 5.5 times the coupling corner at the profiles' corners. A wander corner below the
       coupling corner was rejected, because above shift 10 the step's rounding, then half up, left a mean
       residual that g follows (front end document, training wander and the echo tail section). The
       rounding is now symmetric (DR-19).
     - ``test-top-erle`` (taps and tail against the applied echo on every profile in both roles, three cases
       20 % off the corner) and ``make accept`` (every profile 20 % off). ``dfy_fe_wander_chk``
       (``a_bw_train_step``).
   * - DR-18
     - A master retrains in the quiet gap between windows 2 and 3 (an acquisition timeout there, or a software
       retrain). WAIT sees its transmitter low at once, takes window 3 as window 1 and finishes the echo in
       it. When the slave starts window 4, the window-1 ECHO_TRAIN sees ``far_present`` while transmitting
       with the echo done, which has neither an exit nor a timeout. The canceller and the training wander
       loop then adapt on the far-end signal until the PHY control restarts the schedule. A master whose far
       end is silent through window 2 and back for window 4 ends up the same way without a retrain.
     - medium
     - In window 1, ``far_present`` while transmitting is FAR_END_IN_ECHO whether or not the echo is done.
       The retrain then waits in WAIT for the restart gap and the next schedule starts cleanly. Because
       ``tx_active`` holds for 32 cycles after the last symbol, a window 2 that follows window 1 at once
       overlaps it by up to 32 cycles, so the rule needs the far end over the transmitter for 64 cycles in a
       row (sequencer document, windows and transitions).
     - ``test-top-far`` (``far_retrain_gap``: a software retrain in a quiet end of window 2,
       ``far_silent_window2``: the far end silent in window 2). Each expects WAIT 2,000 symbols after the far
       end returns in window 4 with ``TRAIN_FAIL.FAR_END_IN_ECHO`` set, WAIT in the restart gap and
       ``link_ok`` within 150,000 symbols of the next schedule start. ``test-top-cold`` and
       ``test-top-disturb`` (masters through the normal window 1 to 2 boundary).
   * - DR-19
     - A coupling corner below 1.79 kHz gives K1 = 13 to 15, so the training wander floor K1 - 2 is 11 to
       13, above the shift of 10 where a step rounded half up leaves a mean residual that g follows. The
       model's echo training on len01_con2 with the corner moved to 1.5 and 1 kHz (K1 = 13) gave ERLE 41.0
       and 46.8 dB with taps and tail at -29.9 and -30.2 dB (seed 1), and ERLE 29.2 and 29.6 dB (seed 2).
       At 600 and 300 Hz (K1 = 14 and 15) taps and tail reached only -36.0 and -37.6 dB.
     - medium
     - The step scaler rounds to the nearest integer with a tie rounded away from zero, so a symmetric error
       gives a zero-mean step at every shift, and the floor is K1 - 2 over the whole range of K1, s_t =
       max(s, K1 - 2). At 1.5 kHz, 600 Hz and 300 Hz with seeds 1 to 3 the model then gave ERLE 52.0 to
       52.1 dB and taps and tail at -71.7 to -76.0 dB, and ``make test-top-wander-floor`` with its 1.5 kHz
       and 300 Hz cases in both roles ERLE 45.7 to 49.6 dB and taps and tail at -41.3 to -58.4 dB (front end
       document, coupling corners below 1.79 kHz). The first fix, which stopped the floor at 10 while the step still rounded half up, was reviewed.
       The rounding rule and the floor without the cap came from these measurements and were reviewed with
       DR-25 to DR-34, which found no fault in them. Nothing changes up to K1 = 12, so every profile's figures stand.
     - ``test-loop-step`` (every input at every shift against the rounding rule, and a zero-mean step from a
       symmetric error at every shift). ``test-model-wander`` (``echo-model`` on ``len01_con2`` moved to
       1.5 kHz with seeds 1 and 2, and to 600 and 300 Hz with seed 2: ERLE and taps and tail against their
       targets). ``test-top-wander-floor`` (echo training on ``len01_con2`` with the line moved to 1.5 kHz
       and 300 Hz, so K1 = 13 and 15 and the floor 11 and 13, with ``dfy_fe_wander_chk`` bound:
       ``a_bw_train_step``, echo taps, taps and tail and ERLE).
   * - DR-20
     - In tracking, g's error reaches it through the FFE, whose DC gain is 0.03 to 0.14 in the model's
       least-squares fits of the eight profiles, and through the slicer wander loop, a high-pass at 0.66 to
       1.3 MHz. Against the main-tap path that the step rule assumes, g's loop gain is 0.0005 (4 kHz) to
       0.08 (400 kHz), so g adapts 13 to 2,200 times slower than a tap of the same gear. With leakage on it
       decays. On len01_con2 with a leak shift of 4 and the default interval, the leak rate of 3.0e-6 per
       cycle is 13 times g's restoring rate of 2.3e-7, and g settles near 7 % of its trained value with a
       time constant of about 3e5 symbols.
     - low
     - g takes its leak amount floor(g / 2^ℓ) in the LSBs of its accumulator G, so in every mode it loses
       2^-(ℓ+12) of itself per visit, 4096 times less than a tap. For full-duplex tracking ``EC_LEAK`` is
       0x01000008 (shift 8, interval 256), where g settles within 0.02 % of its trained value on
       len01_con2 and the taps lose 5.8e-4 / G. The drift bound is 2^ℓ (N D + 1) for a tap and
       2^(ℓ+12) (N D_g + 1) for G (echo canceller document, leakage, drift bound under leakage and
       leakage in full-duplex tracking). The fix was reviewed with DR-25 to DR-34, and DR-31 corrects the
       0.02 % above to a computed 0.5 to 2 %.
     - ``test-ec`` (``ec_leak_track``: g within 5 % of its trained value at the setting and at shift 4,
       0.65 % at most measured, every coefficient within its bound; ``ec_leak``), with
       ``a_leak_drift_bound`` and ``a_leak_drift_bound_gain`` in the checker. The top-level ``leak-*`` runs
       (len01_con2 at 4 kHz and the 400 kHz profile, both roles, 1e5 symbols: ERLE at the echo subtraction
       >= 40 dB, slicer SNR >= 21 dB, drift bound, g against the model) keep g within 0.6 to 7.3 LSB of the
       model in all four cases. Three of them miss the ERLE target with leakage off as well (known issues).
   * - DR-21
     - In the master, the far end starts about 30 symbols before the sequencer ends echo training, and the
       residual then carries errors up to about 900 SAMPLE. The tail gain's step, normalized to the present
       \|u\| of 1 to 5 symbols, took g from -0.008 to +0.199 in 6 symbols against a best of -0.148
       (``holdover-p1``: ERLE 34.4 dB). In tracking, the same normalization scales every error by about
       1 / \|u\|, and across master slips g strayed between -0.503 and +0.051.
     - high
     - g's error is bounded at 4 times a running mean of the bounded error magnitudes (at least 8 SAMPLE),
       and the normalization takes 2E as at least K1 - 1, about the power of a typical u. The tracking step
       of g is 2^-4 of the normalized one (offset +4). The stability bound of the delayed update is
       unchanged (echo canceller document, tail gain update and loop delay of the tail gain).
     - ``test-ec`` (``ec_tail_outlier``: far-end bursts at small \|u\| and a lasting rise of the error;
       ``ec_tail``). ``test-top-holdover``, ``test-top-drift``, ``test-top-erle``.
       ``dfy_echo_canceller_chk`` (``a_tail_error_bounded``, ``a_tail_step``).
   * - DR-22
     - The dead band counted in X LSBs of detector error with a truncated phase code and a default of 2. On
       ``len07_con4`` (slope 0.77 X per code) the master moved its code in full duplex only once the phase was
       3.9 codes off, against a bound of 3.
     - medium
     - The phase code is rounded, so the code moves once the filtered error reaches ``DEAD_BAND`` + 1/2 in
       either direction, and the default of 1 is set for the flattest profile (0.75 X per code, 2.0 codes).
     - ``test-top-drift`` (``drift-wander``: phase within the bound of the timing recovery document, see
       DR-37). ``test-top-holdover`` (no code change for a far end one code away). ``drift-slow`` in
       ``make accept``.
   * - DR-23
     - In full duplex the wrap hysteresis held the code at 127 or 0 until the phase was 8 codes beyond and
       then walked 8 codes at once, about -12 dB of the echo, about 16,000 symbols of canceller recovery.
     - medium
     - The hysteresis acts only in TRACK without freeze. In TRACK_FD the dead band guards the wrap, and a code
       held at the wrap at the end of window 2 crosses in HOLD, before the master retrains its echo in
       window 3.
     - ``test-tr`` (no slip on the wrap in TRACK with the default hysteresis or in TRACK_FD, one crossing in
       HOLD from a code held at 127). ``test-top-drift``
       (``drift-crossing``) and ``drift-revolutions`` in ``make accept`` (slips as planned, ERLE after each
       slip).
   * - DR-24
     - A 20 dB burst over the start of the slave's acquisition drove the frequency integrator to about
       -2,680 ppm in gear 0, out of reach of the later gears, and the link returned only after the next
       schedule restart.
     - medium
     - The frequency is clipped to ``TR_CFG.FREQ_LIMIT`` (default +/-244 ppm) and every clipped update
       counts in ``CNT_SAT_TR``.
     - ``test-tr`` (the integrator stops at the limit with a saturation event). ``test-top-ppm``,
       ``test-top-cold`` (pull-in at +/-200 ppm). ``test-top-disturb`` (``loss_burst``).
   * - DR-25
     - A master in TRACK_FD (gear 3, kp 12, ki 24, ``DEAD_BAND`` 1) on a still round trip whose lock point is
       0.3 code from ``pi_code`` (Kd 0.75, raw detector noise 12 X) never moves its code. The detector error
       then follows neither the frequency nor the phase register, and in every cycle that the band leaves free
       both integrate the mean error of 0.225 X open-loop. In a stand-alone model of the specified equations
       FREQ reached 3.2 ppm after 2e5 symbols and 54 ppm after 2e7, growing as the square root of time to the
       244 ppm clip after about 4e8 symbols (6 s), after which ``CNT_SAT_TR`` counts on a healthy link. From
       FREQ = 47.8 ppm, ``drift-wander`` moved the code 3 times instead of 17, and the worst 5,000-symbol mean
       phase error was 6.63 codes against the DR-22 bound of 3.03 (2.82 from FREQ = 0). A warm retrain keeps
       that FREQ through LOSS, WAIT and window 1, so the code ramps during window-1 echo training.
     - medium
     - Fixed. In TRACK_FD the frequency does not integrate the detector error. The phase register becomes
       a reference that the code follows (still in the master, advancing by ``freq`` in the slave), and a
       register of its own, the filtered error, filters the detector error with the leak in every cycle.
       The reference moves by one code when that filter leaves the dead band, which is the filter the
       DR-22 bound assumes. The master's frequency holds, and the slave's moves only by the nudge of
       DR-39.
     - ``test-tr`` (master round trip 0.3 code off for 300,000 symbols: frequency unchanged, no code change,
       no saturation event). ``dfy_timing_recovery_chk`` (``a_freq_hold_track_fd``). ``drift-hold`` in
       ``test-top-drift`` and ``drift-hold-long`` (2e7 symbols) in ``make accept`` (FREQ and ``CNT_SAT_TR``
       read over APB).
   * - DR-26
     - In window 2 (TRACK, hysteresis 8) the code is held at 127 while round(dev) <= 8, and dev settles at
       Kd times the offset, so at Kd 0.75 a lock point up to (8 + 1/2) / 0.75 = 11.3 codes beyond the wrap
       is held. With the lock point 10 codes beyond, dev = 7.5 rounds to 8, the window-3 HOLD crossing walks
       8 codes and the echo is trained there. In window 4 the far end is 2 codes away, the filtered error of
       1.5 X rounds to a move, and the code steps once away from the trained echo (about -30 dB of the
       echo). At 11 codes beyond it steps twice. Every lock point 8 to 11.3 codes beyond the wrap does this,
       about 2.6 % of master starts.
     - medium
     - Fixed. The default ``HYSTERESIS`` was lowered, first to 4 and then to 3 (DR-35). The timing recovery
       document states the held range, (``hysteresis`` + 1/2) / Kd, and the filtered error left after the
       window-3 crossing. The walk rule round(dev + dev / 4) was not taken, because at Kd 1.2 it overshoots
       by half the offset.
     - ``test-tr`` (master on the wrap with hysteresis 0 and the default, lock point 3 codes from 127 held in
       TRACK and crossing once in HOLD). ``drift-crossing-lock10`` in ``test-top-drift`` (lock point 10
       codes beyond the wrap).
   * - DR-27
     - With the far end one code away, the partner's holdover limit, a dead band of 1 leaves a margin of
       1.5 - Kd, that is 0.65 X at Kd 0.85 and 0.75 X at Kd 0.75. The filtered detector noise may be up to
       0.3 X, so the margin is only 2.2 to 2.5 sigma. In 20 seeds of 1e5 symbols of a stand-alone model of the
       specified loop the code moved in 14 (Kd 0.85) and 8 (Kd 0.75) at 0.3 X, in 5 at 0.22 X and in none at
       0.13 X (``len07_con4``). The zero-code-change figure of ``holdover_master``, which runs only on
       ``len07_con4``, therefore holds only below about 0.15 X, and each step costs about -30 dB of the echo
       in window 4. A noisier profile can miss the figure.
     - medium
     - Fixed. A step at the first level beyond the dead band waits until that level has held on one side
       for 4,096 cycles (``TR_BAND_DWELL``), and a level beyond that steps at once. The timing recovery
       document gives each profile's filtered noise (0.029 to 0.097 X in the model, noisiest
       ``len07_con4``) and the phase error bound with the dwell and a noise term (DR-37). In a stand-alone
       model at 0.3 X the code moved in 1 and 3 of 100 seeds (Kd 0.75 and 0.85), and in none of 100 at
       0.2 X.
     - ``test-tr`` (lock point 0.7 code off with three times the noise, 0.17 X filtered: no code change in
       1e5 symbols). The ``holdover-*`` cases of ``test-top-holdover``.
   * - DR-28
     - ``FREQ_LIMIT`` clips the absolute frequency, but the trapped state it guards against (the code turning
       against the far end at about 0.03 code per symbol) is an offset relative to the far end. For a slave at
       +200 ppm the default clips sit at -444 and +44 ppm relative to the far end, so a burst that drives the
       gear-0 integrator negative stops beyond the -427 ppm clip that held the slave at the limit after the
       ``loss_burst`` burst (known issues). A warm retrain keeps the timing integrator, so a clipped value
       also carries into the next acquisition. ``loss_burst`` runs only at 0 ppm.
     - medium
     - Fixed. The clip window is centred on a register that takes the frequency in the cycles listed in
       the timing recovery document (force, search, HOLD, freeze, TRACK_FD) and is cleared by
       ``cold_start``, reset and the master's ``clear_int``. Acquisition after a warm retrain therefore
       clips at +/-``FREQ_LIMIT`` around the frequency held before it. On every ACQ_TIMEOUT the sequencer
       pulses ``clear_int``, which reloads the slave's frequency from that centre and clears the master's
       (DR-40).
     - ``test-tr`` (window around a frequency held at +200 ppm, then around 0 after the master's
       ``clear_int``). ``dfy_timing_recovery_chk`` (``a_centre_follow``, ``a_freq_no_wrap``,
       ``a_freq_reload``). ``loss_burst-p200`` and ``loss_burst-m200`` in ``test-top-disturb`` and
       ``sweep-burst-w1-20000-slave-m200`` in ``test-top-disturb-sweep``. All three bring the link up
       within the figures but miss the check of ``FREQ`` after it (0.96, 2.35 and 57.8 ppm from the far end
       against 0.2 ppm, known issues). In the third the slave's first acquisition under the burst holds a
       wrong frequency inside the window around 0, which the centred window cannot catch.
   * - DR-29
     - The leak amount was read again in every cycle and cleared after a force or a slip shift, while freeze
       and HOLD were said to keep it. With ``INTERVAL`` 256 and ℓ = 8, a freeze that starts at a zero count
       and a force of the tap under the pointer during it gave either 0 or w_forced >> 8 at the first
       adaptation cycle after the freeze. Whether a force to an ignored index (80 to 126) clears the amount
       was not stated. A cycle-level model written from either reading fails against the other.
     - low
     - The echo canceller document now states the rule the RTL has. The amount is read in every cycle, also
       while frozen, in HOLD or with the transmitter off, so those keep the taps, G, the counter and the
       pointer but not the amount. Every force request clears the next amount whatever its index, 80 to 126
       included. The case above gives w_forced >> 8, or 0 if the force came in the last frozen cycle.
     - ``test-ec`` against the cycle-level model, which reads the amount the same way. ``ec_freeze`` has the
       case above at ℓ = 8 and ``INTERVAL`` 256 with the release 2, 5 and 0 cycles after the force, and a
       force of index 100 in the last frozen cycle, and checks the forced tap after the first leak step.
       ``ec_force``.
   * - DR-30
     - The tail gain update defines shift_g = shift + max(2E, K1 - 1) + O with O = -3 in training and +4 in
       tracking. The stability section of the tail gain wrote - O and labelled training O = 3, so with its
       own O training gave 2^-(shift+3) where it stated 2^-(shift-3). It also put g's tracking rate 30 to
       100 times below a tap's, where its own range of 2^-(shift+6) to 2^-(shift+4) against
       2^-shift x 2/3 gives 10.7 to 43.
     - low
     - The stability section now uses the update's O throughout (product below 2^-(shift + O) G, training
       row O = -3). It gives g 3 to 12 times a tap's rate in training and 11 to 43 times less in tracking,
       a tracking time constant of 5e4 to 2e5 symbols at G = 0.61 and shift 11.
     - Documentation only. The RTL and ``a_tail_step`` use the update's O.
   * - DR-31
     - The leakage table took g's restoring rate in tracking as 2.3e-7 at 4 kHz. The specification's own
       figures give far less. g's product at shift 11 with O = +4 is 2^-17 to 2^-15 G (4.7e-6 to 1.9e-5 at
       G = 0.61), and g's loop gain through the FFE of 0.0005 (DR-20) makes r 2.3e-9 to 9.3e-9. g then
       settles 0.5 to 2 % low at ℓ = 8, where the table said 0.02 %, and 7 to 24 % low at ℓ = 4, where the
       text said 0.3 %. The ERLE at ℓ = 8 is not affected, because the tail is 29 to 35 dB below the echo.
     - low
     - The leakage table is restated from the tracking step and loop gain (r 2.3e-9 to 9.3e-9, g's settled
       loss 0.5 to 2 % at ℓ = 8 and 7 to 24 % at ℓ = 4) and marked as computed, not measured. The 0.02 %
       in DR-20 is the earlier figure.
     - Documentation only. A measured rate would come from ``test-top-leak``, which prints the RTL's g
       against the model's at every snapshot. No rate has been taken from those runs.
   * - DR-32
     - At ``EC_LEAK`` = 0x01000008, B = 256 (20,736 D + 1) is 5.3e6 for D = 1 and beyond 2^23 for every
       D >= 2. Tracking steps at shift 11 are about e/2 LSB, so D is tens to thousands, and B_G is beyond
       G's range for every D_g >= 2. ``a_leak_drift_bound`` and ``a_leak_drift_bound_gain`` cannot fire in
       full-duplex tracking, where only the clamp checks that the drift stays bounded.
     - low
     - The echo canceller document now states that at this setting the bound is beyond the 24-bit range, so
       in tracking the invariant is held by the saturating clamp (asserted) and the comparison of g with the
       model, and that the bound assertions can fire in training and at small steps. No check on the mean
       drift in tracking was added.
     - ``a_coef_saturates``, ``a_tail_gain_saturates``. ``test-top-leak`` (g against the model).
       ``test-ec`` (``ec_leak``: B = 658,384 at ℓ = 4, peak 25k).
   * - DR-33
     - The known issues still said that ``dfy_loop_step`` rounds halves up and that the training wander
       floor stops at shift 10, while the front end and reference model documents and DR-19 specify ties
       away from zero and s_t = max(s, K1 - 2) up to 13. The known issues also named DR-21 to DR-24 as
       unreviewed rules but not DR-19's new rounding and floor.
     - low
     - The known-issues list was updated on both points.
     - Documentation only.
   * - DR-34
     - The tail state section said that \|U\| <= 2^(K1+13) + 4096 is below 2^28 for every K1. At K1 = 15,
       which the wander-floor runs of DR-19 use (300 Hz corner), the bound is 2^28 + 4096.
     - low
     - The echo canceller document now gives 2^28 + 4096 at K1 = 15, below 2^29 and inside the 30-bit
       register, with R inside its 22 bits.
     - Documentation only. ``a_tail_state_bounded`` already allows 2^28 + 4096.
   * - DR-35
     - A master held at the wrap still stepped away from its window-3 echo. At Kd 0.75 with the lock point
       5.9 codes beyond 127 and 0.1 X of filtered noise, the phase settled 4.43 codes beyond in window 2,
       the code was held at 127 by the hysteresis of 4, and window 3 walked 4 codes to code 3. In window 4
       the mean error of 1.43 X lay 0.7 sigma under the 1.5 X threshold, stayed above it for 4,096 cycles
       within 1e5 symbols and stepped the code to 4, the DR-26 failure.
     - medium
     - The default ``HYSTERESIS`` is 3. A held code then walks at most 3 codes and leaves at most
       (1 - Kd) 3 + 1/2 = 1.25 X at Kd 0.75. The 5.9-code lock point is no longer held, crosses in window 2
       and settles at code 5, so window 3 does not walk. In the stand-alone model none of 30 runs with lock
       points 4.0 to 5.9 codes beyond (0.1 and 0.3 X) stepped in window 4.
     - ``test-tr`` (master on the wrap with the default hysteresis). ``drift-crossing-lock6`` in
       ``test-top-drift`` (lock point 5.9 codes beyond the wrap, no code step away from the window-3 echo in
       window 4, ERLE).
   * - DR-36
     - With ``freeze`` in TRACK_FD the filtered error still leaked and the dwell still counted, so a master
       could step while frozen. With Kd 0.75 and the lock point 2.2 codes from the code, the level first
       passed 1 in cycle 5,678, freeze came in cycle 9,678, and the code stepped from 64 to 65 in cycle
       9,774. The filtered state also decayed with a time constant of 4,096 cycles.
     - medium
     - With ``freeze`` a TRACK_FD cycle holds the filtered error and the dwell count and makes no step. The
       slave's reference keeps advancing by ``freq``.
     - ``test-tr`` (freeze in TRACK_FD: master with the level beyond the band, no code change in 20,000
       frozen cycles, and the code step exactly 4,096 - 2,000 + 1 cycles after the release; slave at +200 ppm
       turning at ``freq``).
       ``dfy_timing_recovery_chk`` (``a_duplex_freeze``, ``a_duplex_freeze_hold``).
   * - DR-37
     - The drift bound was given twice with different values. The timing recovery document gave 4.06
       codes for ``drift-wander`` and 2.05 for 0.05 ppm, while the test plan and DR-22 checked 3.03 and
       2.03, which a design that meets the timing document can miss (3.33 to 3.58 codes in the model on
       ``len07_con4``).
     - medium
     - The bound is stated once, in the timing recovery document, and the test plan takes it from there.
       It now has the noise term of DR-38: 4.32 codes for ``drift-wander`` and 2.31 for ``drift-slow`` on
       ``len07_con4``.
     - ``drift-wander`` in ``test-top-drift`` and ``drift-slow`` in ``make accept``, with the bound of the
       timing recovery document.
   * - DR-38
     - The bound left out noise. A step needs 4,096 cycles in a row above the band, so noise correlated
       over about that time delays it until the mean is about 1.5 sigma past the threshold. At 0.05 ppm
       and Kd 0.75 the worst 5,000-symbol mean was 2.09 to 2.22 codes at 0.1 X against 2.05, and at Kd
       0.79 with 0.097 X it passed 2.05 in 2 of 6 seeds.
     - medium
     - The bound has a term 2 sigma / Kd with sigma the profile's filtered noise (0.26 code on
       ``len07_con4``). The decaying dwell count was not taken. In the stand-alone model the drift of
       0.05 ppm gave 2.03 to 2.22 codes at Kd 0.75 and 0.1 X and 1.98 to 2.10 at Kd 0.79 and 0.097 X,
       inside 2.31.
     - ``drift-slow`` in ``make accept``, which has not been run on this tree (known issues). The stand-alone
       model runs are not part of the suite.
   * - DR-39
     - The slave kept its gear-3 estimate for the whole link. A slave at -200 ppm that linked with
       ``FREQ`` 28.6 ppm off kept that error, made 526 corrections per 1e5 symbols, each at the immediate
       threshold behind 15 codes of filter lag, and had a mean phase error of 22.7 codes against the
       slave's bound of 5.10. No rule raised a loss or a retrain.
     - medium
     - Each step of the dead band in the slave's TRACK_FD nudges ``freq`` by ``TR_FREQ_NUDGE`` (512 LSB,
       0.24 ppm) in the step's direction one clock later, clipped like every frequency update. The time
       constant is 32,768 symbols. In the model the 28.6 ppm error fell below 0.2 ppm within 131,000
       symbols, a 2 ppm change was followed to within 0.15 ppm with 10 steps, and a ``freq`` 0.01 ppm off
       a still far end made no step. The slave's bound is 3.51 codes once settled. The master's frequency
       still holds.
     - ``test-tr`` (slave 28.6 ppm off at -200 ppm, then a far end 2 ppm faster).
       ``dfy_timing_recovery_chk`` (``a_slave_nudge``, ``a_freq_hold_track_fd`` for the master).
   * - DR-40
     - The ACQ_TIMEOUT rule was half specified and wrong for both roles. The sequencer pulsed
       ``clear_int`` only on the slave's timeout, and ``clear_int`` set the slave's ``freq`` and centre to 0,
       so a warm retry at +200 ppm ran in the window that DR-28 rejected (-444 to +44 ppm from the far
       end). The master's timeout cleared nothing, so a clipped window-2 frequency of -244 ppm turned the
       code through WAIT and window 1 and then centred the next window on -244 ppm.
     - medium
     - The sequencer pulses ``clear_int`` on every ACQ_TIMEOUT. In the slave ``clear_int`` reloads ``freq``
       from the centre and keeps the centre, which holds the frequency from before the pull-in (0 after a
       cold start). In the master it clears both, as at the start of window 3. The sequencer's retrain
       section gives the rule.
     - ``test-tr`` (slave reload of the held frequency, master clear to 0). ``dfy_sequencer_chk``
       (``a_clear_int_acq_timeout``, ``a_clear_int_cause``). ``dfy_timing_recovery_chk``
       (``a_freq_reload``). ``loss_burst-p200`` and ``loss_burst-m200`` in ``test-top-disturb`` (known
       failures on ``FREQ`` after the relink, see DR-28).
   * - DR-41
     - The first TRACK_FD cycle set the reference to ``pi_code`` while the slew limiter moved the code at
       the same edge. A slave at +20 ppm that entered in the cycle before a TRACK step went +1 at entry,
       -1 one clock later and +1 again 197 clocks later (1 of 392 entry offsets in the model).
     - low
     - The first TRACK_FD cycle aligns the reference to code_next, the code of the same edge, and puts the
       rest of the phase into the filtered error, as ``cold_start`` does.
     - ``test-tr`` (400 entries at +20 ppm at every offset to the TRACK steps, none stepping back).
       ``dfy_timing_recovery_chk`` (``a_duplex_align``).
   * - DR-42
     - A ``test-tr`` row accepted a code from 1 to 4 after the HOLD walk and recorded code 4. From 127 a
       walk of k <= ``hysteresis`` = 4 codes ends at code k - 1, so 0 to 3, and code 4 needs a nonzero
       ``freq`` in HOLD.
     - low
     - The test pulses the master's ``clear_int`` at the HOLD entry as window 3 does and expects exactly
       code 3 (round(3 x 1.2) = 4 codes) and a frequency of 0.
     - ``test-tr`` (master on the wrap in TRACK_FD and HOLD).
   * - DR-43
     - Numbers and status disagreed between documents. The interface document gave ``HYSTERESIS`` 8 by
       default against the ``TR_CFG`` reset, DR-25 to DR-28 still read as open, the known issues said the
       slave had no dead band, and a lowered ``FREQ_LIMIT`` was said to clamp a larger ``FREQ``.
     - low
     - Every copy follows the timing recovery document and the register table. A lowered ``FREQ_LIMIT``
       clamps a ``FREQ`` outside the window around the centre. DR-25 to DR-28 are marked fixed. The
       reference model's wording is left to its own document.
     - Documentation only.
   * - DR-44
     - Two rules could be read two ways. The centre's list left out a TRACK cycle without ``det_valid``
       (a master's forward-slip bubble, the 6 cycles after a DSP reset), and "dev" named both a computed
       value outside TRACK_FD and a register inside it, loaded in codes at entry and in X elsewhere.
     - low
     - The timing recovery document lists the cycles that latch the centre, and states that a TRACK cycle
       without ``det_valid`` holds it. The register is the filtered error (``filtered_error`` in the RTL),
       and the document says how its units relate to X and codes.
     - Documentation only. ``dfy_timing_recovery_chk`` (``a_centre_follow``) checks the list.
   * - DR-45
     - A slave that enters TRACK_FD with ``freq`` well off the far end holds lock only to a miss of about
       30 ppm on the side where its sampling drifts early. In the timing model on ``len07_con4`` at +/-200
       ppm, misses of 1 to 10 ppm stay inside the phase error bound (7.66 codes against 9.85 at 10 ppm). At
       -35 ppm the leaky MSE stays above the loss threshold for 6,769 cycles, at -40 and -50 ppm the phase
       slips whole UIs (62.5 to 63.9 codes against bounds of 25.6 and 30.7) and after 2e5 symbols the miss is
       still 9.1 and 27.8 ppm. On the late side +50 ppm holds the bound but the MSE stays high for 1,814
       cycles, and +80 ppm slips. The window-1 burst case of DR-28 enters 49.6 ppm off on the early side.
     - medium
     - Proposed, not made: state the capture range of full-duplex tracking, and have the slave flag a timing
       loss (QUALIFY failure or link loss) on more than 48 net dead-band steps in 16,384 symbols (about 23
       ppm, against about 4 for a 2 ppm drift). A larger nudge on immediate steps (8 x 512 LSB) removed the
       UI slips in the model but not the MSE runs.
     - Not written yet. Proposed: ``test-model-timing`` cases at +/-200 ppm with misses of -50, -30, +30
       and +50 ppm, and a ``test-tr`` row with the early-side 28.6 ppm case.
   * - DR-46
     - The slave's phase in TRACK_FD sweeps its whole dead band, and its transmitter moves with it, so the
       master's round trip sweeps too. With the slave 0.1 ppm off after gear 3, each dead-band step nudges
       by 0.24 ppm and overshoots, so the slave's phase runs from -2.0 to +2.8 codes. Both ends use the same
       ``DEAD_BAND``, so the master reaches its own threshold and steps away from its trained echo: 5 and 6
       steps in 1.5e6 symbols in a two-unit model run at equal detector slopes, 13 and 14 with the master's
       slope at 0.85, and 4 in 3e5 symbols with the slave 2.35 ppm off (the first after 13,005 symbols).
       Each step costs about 30 dB of the echo.
     - medium
     - Proposed, not made: a master band wider than the slave's excursion, for example a default dead band
       of 2 in the master with its phase error bound restated (0 master steps in the 0.1 ppm runs, 1
       instead of 4 in the 2.35 ppm runs), or a slave nudge that does not overshoot.
     - Not written yet. Proposed: a two-unit case in ``test-model-timing`` (slave 0.1 and 2.35 ppm off, 1.5e6
       symbols, no master step) and a ``holdover`` case whose far end follows a slave's TRACK_FD wander.
   * - DR-47
     - Freeze holds the dwell count, which is stale at the release. A master whose lock point is 2.2 codes
       off with a count of 4,000 at the freeze, and whose round trip returns to 0.2 code off during a
       20,000-cycle freeze, steps 96 cycles after the release, away from the lock point and its echo.
     - low
     - Proposed, not made: restart the dwell count at the first unfrozen TRACK_FD cycle and keep the
       filtered error.
     - Not written yet. Proposed: the case in ``test-model-timing`` and ``test-tr`` (no step within 4,096
       cycles of the release).
   * - DR-48
     - The aligned entry of DR-41 moves the fraction of the slave's TRACK phase into the filtered error,
       where it stays inside the dead band. A slave at +200 ppm with an exact frequency sits -0.27 to +0.50
       code off its lock point after the entry, depending on the entry cycle, and the master's round trip
       moves by the same amount.
     - low
     - Proposed, not made: the slave keeps its TRACK phase as the reference at entry, with the filtered
       error cleared.
     - Not written yet. Proposed: a model entry check, mean sampling phase over 5,000 symbols before and
       after the entry within 0.1 code at 20 and 200 ppm.
   * - DR-49
     - The unit document records the first step of the DR-36 freeze case 6,181 cycles after the freeze,
       while the rule gives 2,096 cycles after the release (a held count of 2,000 at a steady level). The
       check only asks for a step after the freeze, so it passes either way.
     - low
     - The old case placed the lock point for 1.65 X, within two sigma of the 1.5 X threshold, so the level
       fell back into the band and the dwell restarted. The count was 102 at the freeze, not 2,000, and
       it restarted again after the release, which gave 6,181. The RTL holds the count as the rule says.
       The case now places the lock point for 2.0 X, freezes when the testbench's own count of cycles
       beyond the band reaches 2,000, fails if the level returns into the band before the step, and
       expects the code to move exactly 4,096 - 2,000 + 1 cycles after the release (the step two edges
       before the code). No tolerance is needed, because noise cannot move a step while the level stays
       beyond the band. The unit document records 2,097.
     - ``test-tr`` (freeze in TRACK_FD, master).
   * - DR-50
     - A freeze in the first TRACK_FD cycle is claimed by both the entry rule (align the reference and the
       filtered error) and the freeze rule (hold the filtered error). Either choice breaks one of the
       checker's assertions, and the model applies the entry rule.
     - low
     - The entry wins, as the RTL, the model and the checker already did. The cycle aligns the reference to
       code_next and moves the rest of the phase into the filtered error, and the freeze holds them from
       the next cycle, with a dwell count of 0. No later cycle aligns, so with the freeze winning the
       master's reference would keep a fraction and ``a_duplex_align`` and ``a_master_reference_still``
       would fail. ``a_duplex_freeze_hold`` leaves out the first TRACK_FD cycle, so it holds with this
       order. The timing recovery document (full-duplex tracking) states the rule.
     - ``test-tr`` (freeze in the first TRACK_FD cycle, master and slave at +200 ppm).
       ``test-model-timing`` (``timing-rules``, entry under freeze in each role).
       ``dfy_timing_recovery_chk`` (``a_duplex_align``).
   * - DR-51
     - The step of the last update before a freeze or HOLD reaches the phase and frequency in the first
       frozen or HOLD cycle by the specification (the loop filter and the interface's meeting table), but
       the reference model drops it and applies the first step after HOLD one cycle early.
     - low
     - The model registers the steps as the RTL does. The mode, freeze and shifts of the cycle before decide
       whether a step reaches the loop, so the last update reaches the phase and the frequency in the
       first HOLD or frozen cycle and the first cycle after has none. The model also kept the nudge of a
       step in the last TRACK_FD cycle from HOLD, where the loop filter equations, the RTL and
       ``a_freq_no_wrap`` apply it. The timing recovery document (loop filter) now states both once.
     - ``test-model-timing`` (``timing-rules``: the last update into HOLD and into ``freeze`` at a gear
       change, the first and second cycle after each, and the nudge in HOLD).
   * - R2-1
     - The master trains at code 3 and the round trip then shrinks by 12 codes. The code wraps from 0 to 127,
       one far-end symbol is never sampled and the PCS loses its alignment with nothing marked at the ports.
     - high
     - A backward slip inserts one placeholder symbol through a four-entry elastic buffer at the output. A
       forward slip drains the buffer, and a full buffer is a link loss.
     - ``test-top-slip`` (``slip_bwd``: one placeholder exactly at the skipped symbol, no realignment).
       ``formal-seq_output`` (nothing lost, duplicated or reordered in the buffer).
   * - R2-2
     - In the master the ADC sampling instant moves through the whole clock period, so some code puts the ADC
       output change on the capturing clock edge.
     - high
     - The interface requires ``adc_data`` to be launched by ``clk`` two cycles after the sampled period for
       every code. The bubble and the echo tap shift are delayed by the same two cycles.
     - ``test-top-sweep`` (all 128 codes with the line model obeying the contract) and ``test-top-slip``.
   * - DR-52
     - The reference model still reloads the slave's frequency from the centre on ``clear_int``. In
       ``timing-rules`` a slave held at +200 ppm and pulled into its clip gets +200 ppm back after
       ``clear_int`` in HOLD and its retry clips at +444 ppm, where the timing recovery document gives 0
       and +244 ppm. With a nudge pending in TRACK_FD the model keeps the slave's frequency, where the
       specification clears it. The reference model document states the old rule as well. So
       ``test-model-timing`` passes on the reload while ``test-tr`` passes on the RTL's clear (frequency
       and centre 0 after -429,620 LSB held).
     - low
     - Fixed: the loop object clears the frequency, the centre and the nudge on ``clear_int`` in both
       roles, ``timing-rules`` expects 0 and a retry clip at +244 ppm in each role, and the reference model
       document describes the clear as the timing recovery document does.
     - ``timing-rules`` in ``test-model-timing``.
   * - DR-53
     - With ``MSE_CFG.SHIFT`` at 0 the average keeps only its last input, so the preset lasts one edge and
       the flags read errors from before it. Take ``mse_preset`` high in cycle 0 and the first cycle of the
       new state as cycle 1. The accumulator holds the preset in cycle 1 and the error of bus cycle -1 in
       cycle 2, which the output shows in cycle 3. The flag of cycle 4 is formed from that error and the
       flag of cycle 5 from the error of bus cycle 0. A slave retry that leaves WAIT after one cycle can
       then go from ACQ_BLIND to ACQ_DD in cycle 5 on a small error of the failed state, and with
       ``QUAL_TIME`` at 0 QUALIFY can reach LINK_UP in cycle 5 on an error from RESUME.
     - low
     - Open, proposed fix: the preset also fills the error and square registers ahead of the accumulator
       so that both carry 2^20 - 1. The first error to reach a flag is then the one on the bus in cycle 1
       (the flag of cycle 6 at a shift of 0). The alternative is to state in the sequencer document that
       the rule holds from a shift of 1.
     - None written.
   * - DR-54
     - A transmitter gap too short to raise ``tx_settled`` neither clears the energy nor restarts the
       hold-off, but it empties the average of echo. Take a master started from IDLE inside a transmit
       window, more than 8 x 2^s cycles into ECHO_TRAIN at s = 7, with about 430 LSB^2 of residual echo on
       ``len07_con4`` (so ``echo_quiet`` is low), and a restart gap of 150 symbols. ``tx_active`` is low
       for 118 cycles, the energy falls to 198 and ``echo_quiet`` is set 9 cycles after the transmitter
       returns. The echo lifts the energy back above 400, and 163 cycles later the 64th overlap cycle ends
       window 1 as FAR_END_IN_ECHO with no far end on the line. This comes from a cycle model of the
       sequencer document's rules with the residual shaped like the profile's echo. In HOLDOVER or window
       3 the same gap fails at once, or with the echo on gear 3 leaves for RESUME or QUALIFY on an echo
       that never fell below 200. In the model, gaps of 150 to 159 symbols with about 410 to 460 LSB^2 of
       residual do this. The sequencer document also says the restart matters from a stop of 128 cycles, where
       ``tx_settled`` needs 160 silent symbols, and that the hold-off starts again when the transmitter
       returns from a restart gap, which does not hold for the testbench's gap of 64 symbols.
     - low
     - The hold-off count restarts in every cycle after one with ``tx_active`` low, so ``echo_quiet``
       needs 8 x 2^s cycles of unbroken transmission after a stop of any length (sequencer document,
       Far-end energy).
     - ``test-top-quiet``: window 1 with stops of 150, 154 and 158 symbols and HOLDOVER with 154, on a
       line with our echo alone
   * - DR-55
     - The interface gives no outcome for a ``CTRL`` write that meets a training failure. With
       ``CTRL.ENABLE`` = 0 or ``MANUAL`` = 1 in access phase A and a slave whose ACQ_DD sees its
       transmitter in A + 1 before acquisition is done, the sequencer's priority takes it to IDLE or
       MANUAL at the edge that ends A + 1. The ACQ_TIMEOUT then reaches neither ``fail_event``,
       ``TRAIN_FAIL`` nor ``IRQ_STATUS.TRAIN_FAIL``, and no ``clear_int`` follows. ``FREQ`` keeps the
       frequency of the failed pull-in, the centre takes it in the HOLD cycles of IDLE, and the next
       training with the same role is a warm start on it. A pull-in clipped at -244 ppm with the far end
       at +200 ppm gives that training a window from -488 to 0 ppm, so it cannot pull in and loses a
       schedule before its own ACQ_TIMEOUT clears the frequency. The same write one cycle earlier reports
       the failure and clears.
     - low
     - Open, proposed fix: add the meeting to the interface table with its outcome (failure dropped,
       frequency kept), or have the sequencer report the failure and pulse ``clear_int`` in the first IDLE
       or MANUAL cycle.
     - None written.
   * - DR-56
     - The schedule needs in the sequencer document disagree with the gear table and leave out the
       master's window 2. They give 768 x 16 = 12,300 cycles of echo gears, where the register defaults
       give 64 + 128 + 256 = 448, that is 7,168 cycles. In window 2 the master needs about 170 cycles to
       see the far end, 16 x (512 + 11) = 8,368 cycles of search plus walks of up to 364, then the blind
       phase and 640 x 16 = 10,240 cycles of FFE gears from the ACQ_DD entry, about 19,100 cycles plus the
       blind phase. A PHY control that sizes window 2 from the stated echo window (for example 14,000
       symbols) ends it before ``acq_done``, so the master fails with ACQ_TIMEOUT when its transmitter
       starts window 3, on every schedule and on a healthy line. The sum stays far inside 150,000 symbols
       (about 40,000 plus the echo convergence), and the testbench's 40,000-symbol window 2 hides the
       omission.
     - medium
     - Fixed in the sequencer document, which takes the echo gear time from the gear table and gives the
       master's window-2 need with its dependence on ``SEARCH_DWELL``.
     - None written. ``test-top-cold`` runs the master with a window 2 of 40,000 symbols only.
   * - DR-57
     - Some documents disagree on the new rules. The register section says the ``MSE`` estimate is preset
       when training starts, and leaves out the preset on entry into QUALIFY that a read in window 4 shows.
       The sequencer checker paragraph says no MSE flag is high in the three cycles after a preset, while
       its MSE section forms all three from 2^20 - 1, which sets the loss flag. The test plan lists one
       ``clear_int`` cover point, with the ACQ_TIMEOUT of a slave, while the rule and the sequencer
       document cover every failure in both roles (``c_clear_int_other_failure``). The README still
       places the frequency window around the frequency held at a warm start, which after a failure is 0.
       The pulse cases of ``clear_int`` are stated in both the sequencer and the timing recovery documents
       and the clear itself in four places, all in agreement.
     - low
     - Fixed: the register section names both presets, the checker paragraph names its
       assertions and leaves the rule to the MSE section, the test plan lists ``clear_int_other_failure``, and the README gives the
       window around 0 after a failure. The pulse cases are given in the sequencer document only, and what
       the clear does in the timing recovery document only.
     - Documentation only.
   * - DR-58
     - The echo canceller document said that a cycle with E high that changes neither tap 79 nor g costs
       nothing. With the second window open it renews the window at the next forward slip. Take a forward
       slip in R, a backward one in R + 2, a force of tap 79 from ρ = -39 to +39 in R + 3, a forward slip in
       R + 6, a backward one in R + 8, a leak step of amount 0 in R + 9 and a forward slip in R + 12. The
       sums made in R + 4 and R + 5 leave 78/16 SAMPLE off, and without the leak step they are exact. The
       error stays within the document's bound over 160 cycles, which counts the force.
     - low
     - Fixed in the echo canceller document (Output correction), which gives this case and says when the
       renewal is free. The document also gives the 81-cycle life of a partial sum and the limit of 128
       taps, beyond which forward slips a whole turn apart leave estimates wrong with no event.
     - ``ec_slip_event`` in ``test-ec`` checks every estimate of such walks against the bound. The
       reviewer's model, not in the suite, also ran the case above.
   * - DR-59
     - A run of fewer than 32 zero symbols keeps ``tx_active`` high and the hold-off running, but empties
       the energy average of echo. At ``MSE_CFG.SHIFT`` = 5 with ±1 symbols, an 81-SAMPLE echo (410
       LSB^2) and a canceller that does not adapt, 23 zeros in cycles 296 to 318 take the energy to 197 in
       cycle 327, ``echo_quiet`` is high from 329, the echo lifts the energy above 400 in 426 and window 1
       ends as FAR_END_IN_ECHO at edge 490. One run halves the average from 22 zeros at s = 5 and from 6
       at s = 3. At s = 7 one run cannot, but runs of 31 zeros with one symbol between them reach 199 in the
       third run. With the canceller training at gear 0, ternary symbols and a one-tap echo, s = 4 still
       fails.
     - low
     - Fixed. The activity block keeps a transmit density with the energy's filter, shift and clear, and
       ``echo_quiet`` counts a low energy only while ``echo_fed`` shows the density above one half in each
       of the last 128 cycles (sequencer document, Far-end energy). This covers single runs, repeated runs
       and sparse patterns of any length at every shift.
     - ``quiet_runs`` in ``test-top-quiet``: one run of 28 zeros at s = 5, one of 24 at s = 4, eight runs
       of 31 and twelve of 16 at s = 7, on an echo-only line with the loops frozen. Each failed on the tree
       before the fix and passes on the fixed one. ``a_echo_quiet_needs_fed`` and ``a_echo_fed_model`` in
       the sequencer checker.
   * - DR-60
     - At ``MSE_CFG.SHIFT`` = 0 the hold-off of 8 cycles ends before the echo of the first symbols reaches
       the energy (the residual of a symbol sent in cycle t reaches the registered flag in t + 11), so
       ``echo_quiet`` rises on the silent line at the entry of window 1. With an 81-SAMPLE echo and ±1
       symbols, FAR_END_IN_ECHO follows at edge 123.
     - low
     - Fixed by the rule of DR-59. At the entry of a window the density and the energy rise together, and
       ``echo_fed`` needs 128 cycles of density above one half, longer than the echo's lag into the energy
       flag.
     - ``quiet_entry-0`` in ``test-top-quiet`` (alternating symbols from a silent line at s = 0) failed on
       the tree before the fix and passes on the fixed one. ``quiet_entry-1`` is the control.
   * - DR-61
     - The sequencer document says that the energy of independent symbols is the sum of the tap energies, so
       that while ``echo_fed`` is high an energy below ``FAR_END_THRESH`` / 2 means an echo below
       ``FAR_END_THRESH`` at any later density. That holds for the mean only. A residual that spans several
       taps is correlated over them, and its average over 2^s symbols swings far beyond the factor of 2 that
       the rule allows. For a frozen residual of 80 taps falling by 0.9 per tap, the energy on random symbols
       lies between 0.49 and 2.15 times its mean (0.1 % and 99.9 % points) at s = 7, and between 0.29 and 3.7
       times at s = 5. At ``MSE_CFG.SHIFT`` = 7 with random ±1 symbols (no zero at all), B = 3 and that
       residual at a summed tap energy of 320 LSB^2, ``echo_quiet`` rose 1,935 cycles after the window entry
       on an energy of 199, the energy reached 500 and window 1 ended as FAR_END_IN_ECHO 2,259 cycles after
       the entry (window 3 after 2,167). With the same shape decaying from 50 times the threshold with a time
       constant of 1,024 cycles to a floor of 0.05 to 0.4 of it, window 3 failed before gear 3 in 2 to 19 %
       of 200 seeds. After gear 3 the same crest ends window 3 or HOLDOVER in QUALIFY or RESUME on a silent
       line. The rule without ``echo_fed`` fails the same cases.
     - medium
     - Partly fixed. The hold-off now also restarts after every cycle with the energy flag not below
       ``FAR_END_THRESH`` / 2, so the energy must stay low for 8 x 2^s cycles (sequencer document,
       Far-end energy). The reviewer's model was run again with this rule, 200 runs of 12,000 cycles for each
       setting, ±1 symbols and residuals of 0.3 to 1.2 times the threshold. No window failed any more with a
       residual of 0.8 times the threshold or more falling by 0.7 per tap or with random taps, at s = 4, 5
       and 7, and none with the seven-tap echo of ``test-top-quiet`` at any s from 3 to 7, where the old hold-off
       failed in 68, 97 and 32 % of the runs at s = 3, 4 and 5. What remains are residuals whose mean lies
       near or below ``FAR_END_THRESH`` / 2 and whose swings still pass ``FAR_END_THRESH`` (falling by 0.9
       per tap at 0.3 of the threshold, window 3 failed in every run at s = 4 and in 90 % at s = 5), the
       same shape at 0.8 of the threshold at s = 4 (31 % of window-1 and 38 % of window-3 runs), and flat
       residuals of 80 equal taps at s = 5 and below. The proposed quiet threshold of
       ``FAR_END_THRESH`` / 8 was not made, because it changes when every echo window ends. Listed in the
       known issues.
     - ``quiet_swing-4`` and ``quiet_swing-5`` in ``test-top-quiet`` (random symbols alone on the seven-tap
       line, the average dips below ``FAR_END_THRESH`` / 2). ``a_echo_quiet_holdoff`` in the sequencer
       checker follows the new hold-off.
   * - DR-62
     - A lower ``MSE_CFG.SHIFT`` multiplies the energy output by 2^d for a step of d, because the
       accumulator keeps its sum (sequencer document, Leaky average). With ``echo_quiet`` already set this
       raises ``far_present`` on a silent line. In window 3 at s = 7, with a single-tap echo of 250 LSB^2
       (167 on random ternary symbols) and ``echo_quiet`` set after the hold-off, a write of 5 in cycle A
       takes the energy to 672 in A + 2, and FAR_END_IN_ECHO follows in A + 3. A step from 9 to 7 ends
       window 1 in A + 66. ``echo_fed`` cannot help, since the density output grows by the same factor. The
       interface lets software write ``MSE_CFG`` while a window is open. A raised shift is covered. With a
       single-tap echo the new rule never failed on one in the model (1,220 runs), where the old rule failed
       on a step from 3 to 6 in every seed.
     - low
     - Open, proposed fix: on a change of the shift, clear the energy and density accumulators as when
       ``tx_settled`` rises, clear ``echo_quiet`` and restart the hold-off. Otherwise the interface document
       should ask software to change ``MSE_CFG`` only outside the echo windows.
     - None written. The reviewer's model, not in the suite, ran the cases.
   * - DR-63
     - The sequencer document leaves a residual echo whose energy depends on the order of the symbols to the
       known issues, but the known issues have no such entry, and every residual of more than one tap is
       one. Symbols that follow the signs of the taps lift the energy to (sum of \|h_i\|)^2 / 16, up to 80
       times the summed tap energy (19 times for a residual falling by 0.9 per tap). At s = 7 after random
       ternary symbols, 64 symbols of +1 lift a same-sign residual of 100 LSB^2 (about 66 on random symbols,
       with ``echo_quiet`` set) to 676, and alternating symbols lift an alternating-sign residual of 40 LSB^2
       to 760. Both end window 1 as FAR_END_IN_ECHO. The old case at s = 0 with alternating symbols
       throughout is safe under the new rule, because the energy of a periodic pattern is constant once
       every tap is fed (no failure at s = 0, 3 and 7 with five echo shapes). A change of pattern after
       ``echo_quiet`` is not safe. Two equal taps of 500 LSB^2 read 0 on alternating symbols, and after a
       change to random ternary symbols window 3 failed in all 20 seeds at s = 0 and in 30 % of them at s = 7.
     - low
     - Open, proposed fix: add the known issue with these cases, and state in the interface document
       (Training schedule) that the rule needs independent, scrambled symbols from the PHY control
       throughout the echo windows.
     - None written. The reviewer's model, not in the suite, ran the cases.
   * - DR-64
     - The new paragraphs give 9 + B + i cycles, at most 119, from a symbol to the energy flag. The documents
       give 8 + B + i, at most 118. Tap i of the sample on ``adc_data`` in cycle n takes the symbol of cycle
       n - B - i (echo canceller document, Echo estimate), the residual of that sample is on the bus in
       n + 3, the energy output shows it 4 cycles later and the flag is registered once more. DR-60's t + 11
       is the same count with B = 3. The argument still holds, because the 128 cycles of ``echo_fed`` cover
       the largest lag of 116 cycles from the density output to the flag. The paragraph also says that
       ``echo_fed`` is never high at s = 2 or less. On random ternary symbols at s = 2 it was high in 419 of
       1.01e8 cycles, in 52 stretches, and at s = 0 and 1 it never was.
     - low
     - Fixed in the sequencer document (Far-end energy), which gives 8 + B + i and 118 and the share of
       cycles with ``echo_fed`` high at each small shift.
     - Documentation only.

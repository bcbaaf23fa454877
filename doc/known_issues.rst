Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target. Figures were taken from ``make test`` on this tree unless a line says otherwise.

Failing tests
-------------

- ``test:erle-slave-len01_con2`` ERLE 39.2 dB against 40 dB (echo 28.7 LSB rms, residual 0.313 LSB rms). The
  testbench's residual keeps the rounding of the estimate to a SAMPLE LSB and of the AGC output to a whole
  LSB, together about 1/12 LSB\ :sup:`2` (0.289 LSB rms) once the mean is removed, and at this echo level
  that alone limits its figure to 39.9 dB. The rest of the residual is about 0.12 LSB rms (47 dB). Taps and
  tail are -50.3 dB from the applied echo and the 80 taps -52.3 dB, and the model's checks pass.
- ``test:erle_wander_floor-slave-1500`` ERLE 39.15 dB against 40 dB on ``len01_con2`` with the line's corner
  moved to 1.5 kHz (K1 = 13). The echo is the same 28.7 LSB rms as in ``erle-slave-len01_con2`` and the
  residual 0.316 LSB rms, so the testbench's rounding floor of that case applies here too. The 80 taps are
  -55.9 dB from the applied response, and the model's checks pass (taps and tail -42.3 dB, ERLE of taps,
  tail and wander 51.2 dB). The master runs at both moved corners pass.
- ``test:erle_wander_floor-slave-300`` Same at 300 Hz (K1 = 15): ERLE 38.97 dB, residual 0.323 LSB rms, taps
  -55.0 dB, and in the model taps and tail -35.8 dB and ERLE 50.0 dB.
- ``test:holdover-p1`` With the partner's holdover error at its limit of one code (DR-7), the ERLE of the echo
  taps and the tail section against the applied echo in window 4 is 34.4 dB against 40 dB (26.8 dB with the
  earlier tracking gears). SNR (31 dB) and code changes (0 per 1e5 symbols) are on target. The taps are not
  the cause: a least-squares fit of the 80 taps and the tail to the recorded echo reaches 67.6 dB, and the
  snapshot taps with the best tail gain for them (-0.148) would give 42.3 dB. The snapshot's own tail gain
  is -0.277 (+0.185 with the earlier gears). Most of that error comes from the start of window 4. The far
  end starts about 30 symbols before the master leaves echo training, and in those symbols the residual
  carries the far-end signal (errors up to about 900 SAMPLE). The taps hardly move, but the tail gain's
  normalized training step is large while \|u\| is only 1 to 5 symbols, and g went from -0.008 to +0.199
  in 6 symbols. Tracking then has to undo that. A build whose tracking step of g was 256 times smaller
  (for this run only) kept g at +0.20 to the end (26.5 dB), so the tracking step only decides how g
  recovers.
- ``test:holdover-m1`` Same as ``holdover-p1``, 33.9 dB, tail gain -0.288, 42.5 dB with the best tail gain.
- ``test:drift-wander`` A 4-code sinusoidal wander of the round trip with a period of 1e5 symbols: the sampling
  phase lags by up to 4.07 codes against the test's own bound of 3 codes, and the ERLE is 37.6 dB. No link
  loss or symbol error. The bound takes the dead band's 2.5 codes from a detector slope of 1.2 X per code,
  but on ``len07_con4`` the code moved only once the phase was about 3.9 codes off, a slope of about 0.77.
  The ERLE has the cause of ``holdover-p1``: the snapshot taps with the best tail gain reach 43.8 dB, and
  the snapshot's own tail gain (-0.241 against -0.149) leaves 37.6 dB. With the earlier tracking gears the
  taps could not follow the 10 code moves (37.0 dB, 37.0 dB with the best tail gain as well).
- ``test:drift-crossing`` A master drifting at 2 ppm across the wrap (code 121 to 7 and back): ERLE 38.2 and
  23.9 dB after the two slips, no link loss, one symbol error, SNR 30.1 dB. With the earlier tracking gears
  (shift 16, a time constant of about 160,000 symbols at G = 0.61) the taps barely moved over the 17 codes
  and the ERLE was 10.4 and 14.1 dB. The tail gain is the main cause now: after the second slip it is
  -0.482 against a best -0.143, and the snapshot taps reach 35.2 dB with the best tail gain. The wrap
  hysteresis adds to it. It holds the code at 127 until the phase is 8 codes beyond and then walks 8 codes
  at once, a step of about -12 dB of the echo. With the full-duplex hysteresis set to 0 in a run with the
  earlier settling time of 2,000 symbols, so that the dead band alone guarded the wrap, the taps with the
  best tail gain gave 34.7 dB after the second slip instead of 28.2 dB.
- ``test:drift-revolutions`` (``make accept``) Eight slips at one code per 1,000 symbols: ERLE 25.7 to 39.1 dB
  after the slips against 40 dB, with the tail gain between -0.503 and +0.051 against a best of about
  -0.148. No link loss, 3 symbol errors (at most 32 allowed), SNR 28.5 dB over the run. At this rate the
  taps lag the drift by about 5 codes, about -16 dB of the echo, so the ERLE can only return once the
  drift stops. The earlier tracking gears gave 3 link losses and an SNR of 12.8 dB.

All 32 ERLE runs of ``make accept`` with the real coupling corner 20 % above (``corner_p20``) or below
(``corner_m20``) the programmed one were run on this tree, as single make targets. Taps and tail came within
-44.6 to -55.8 dB of the applied echo in all of them, and the ERLE was 41.1 to 52.5 dB in 30. The slave on
``len01_con2`` misses the ERLE for the reason given for ``erle-slave-len01_con2`` above.

Four use case 1 cases miss the comparison with the model run from the restart defaults, while the
comparison with the model started from the RTL's snapshot, the 21 dB target and the symbol error rate are
met. In two of them the model ends below the RTL. During its 4,000 blind lines the slicer wander correction
is held, so the model puts a low-frequency noise predictor into its FFE postcursor and DFE taps (every
postcursor tap near -0.07, every DFE tap near -35 Z) and keeps it in tracking, because trading it against
the wander correction hardly changes the MSE. The RTL settles with small postcursor taps there. Its own
blind phase is much shorter (ACQ_BLIND lasted 696 symbols in ``cold_start-slave-0``), so a model blind
phase that ends on the sequencer's ``DD_THRESH`` rule would be the fairer reference. That has not been
tried. In the other two the slave leaves window 1 with small postcursor taps, and in full duplex even the
final shifts of 9 and 8 move the split toward the model's point only part of the way within the record.

- ``test:restart_steady_short-slave-len01_con2`` RTL 34.17 dB against 33.32 dB for the model from the restart
  defaults (+0.84 dB, target within 0.5 dB). On the recording before the gear change, 1,000 blind lines gave
  33.75 dB.
- ``test:restart_steady_short-slave-len05_con2`` RTL 32.05 dB against 31.05 dB for the model from the restart
  defaults (+1.00 dB), as ``slave-len01_con2``.
- ``test:restart_steady_short-slave-len03_con3`` RTL 31.08 dB against 32.01 dB for the model from the restart
  defaults (-0.93 dB), least-squares optimum 33.17 dB. The RTL gained 1.2 dB from the gear change.
- ``test:restart_steady_short-slave-len12_con2`` RTL 30.71 dB against 31.22 dB for the model from the restart
  defaults (-0.51 dB), as ``slave-len03_con3``.

- ``test:erle-slave-len01_con2-corner_m20`` ERLE 39.3 dB against 40 dB, 80 taps -54.2 dB, taps and tail -53.2 dB
  in the model.
- ``test:erle-slave-len01_con2-corner_p20`` ERLE 39.2 dB against 40 dB, 80 taps -55.9 dB, taps and tail -47.9 dB
  in the model.

Missed targets
--------------

- Area. ``make synth`` gives 134,246 cells and 12,609 flops against the plan's 60k to 90k. The echo canceller
  is 67,377 cells and 7,313 flops with its tail section, 842 per tap against at most 740. Two tries were made:
  the chain now adds coefficients rounded to 4 fraction bits with no third operand (about 266 cells per
  stage instead of 515), and the coefficient bank builds its operand, slip shift, clamp, restart and force as
  one AND-OR per bit (428 cells per tap instead of 486). The rest of the bank is the update adder, the 24 flops
  of each tap and the snapshot shadow with its enable multiplexers. The FFE is 31.8k cells against about 13k.
- Layout. The reduced top (16 echo taps, 8 FFE taps) is still above the 40k cells at which the requirements ask
  for reduced sizes or unit-by-unit layout, so ``make pnr`` was run only through floorplan in an earlier
  build and not at all on this tree. No layout was routed, so the routed-netlist test and the Icarus start
  from X have not been run either.
- Hold before clock-tree synthesis. ``make synth`` reports -0.158 ns of hold slack (TNS -720 ns) at the fast
  corner on flop-to-flop paths with ideal clocks and 0.3 ns of uncertainty. Hold repair belongs to the layout.
  Setup slack at the slow corner is +1.15 ns.
- Equalizer optimum. Use case 1 reports the RTL against the least-squares fit of the same FFE and DFE
  structure on the same samples, without a target. With the final FFE and DFE shifts of 9 and 8 the RTL is
  0.6 to 3.2 dB below it, most on ``slave-len15_con4`` (25.6 dB against 28.8 dB). With the earlier shifts of
  13 and 12 it was 0.6 to 5.6 dB below. The fit has no slicer wander correction and no step noise, and the
  remaining gap is the slow direction along which FFE postcursor taps and DFE taps share the postcursor ISI
  (see the FFE document). The 1e6-symbol cases of ``make accept`` have not been run with the new shifts.

Features and tests not run
--------------------------

- ``make accept`` has not been run in full on this tree. Its ERLE runs with the corner 20 % off were run (see
  above); its use case 1 cases at 1e6 symbols were run on an earlier build only for ``steady-slave-len07_con4``
  and ``steady-master-len15_con4`` (both on target); the 1e6-symbol ``ppm`` and ``test-top-disturb-long``
  runs and ``drift-slow`` were not run. ``drift-revolutions`` was run alone (see above).
- The tail gain's normalized step came from simulation after the design review of the tail section, and has
  had no review of its own.
- After a 20 dB burst that still covers the start of window 1 (``loss_burst``), the slave does not qualify in
  that schedule, so ``link_ok`` returns only after the next schedule restart (about 233k symbols after the
  burst, 102k after the restart, inside the 150,000 of the specification). The slave does not lock at a wrong
  phase but at a wrong frequency. The burst (rms 3.5 times the ADC full scale) clips about three quarters of the
  samples. The AGC scales the clipped samples to about the outer slicer levels (level 440 to 475), so the MSE
  falls to 5,000 to 7,500 during the burst and acquisition moves to ACQ_DD 600 symbols after ACQ_BLIND. The
  timing loop spends its whole gear 0 (2,048 symbols) on detector errors from the burst, and its integrator
  walks to -5.76e6 LSB (about -2,680 ppm) within 1,400 symbols. Gears 1 to 3 cannot pull back from there, so
  ``pi_code`` turns by about 0.34 code per symbol to the end of window 1. The MSE of 7,000 to 18,000 still meets
  ``DD_THRESH`` and acquisition counts as done, holdover runs on that frequency, and the link fails
  ``QUALIFY_TIMEOUT`` in window 4. The warm retrain keeps the integrator, and the next schedule, without a
  burst, pulls in from it on gear 0. The figures come from a trace of the sequencer and the timing loop filter
  in ``loss_burst``, which is not part of the suite. We see no small fix inside the sequencer. Its MSE
  cannot tell the clipped burst from a far end, and neither the ADC clip flag nor the loop frequency reaches it
  now.

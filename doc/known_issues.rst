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
- ``test:drift-wander`` A 4-code sinusoidal wander of the round trip with a period of 1e5 symbols: the sampling
  phase lags by up to 4.08 codes against the test's own bound of 3 codes. No link loss or symbol error. The
  bound takes the dead band's 2.5 codes from a detector slope of 1.2 X per code, but on ``len07_con4`` the
  code moved only once the phase was about 3.9 codes off, a slope of about 0.77. The ERLE is met (42.1 dB)
  since the tail gain's error is bounded and its step floored. The tail gain ends at -0.113 against a best
  of -0.149 for the snapshot taps, which would give 43.7 dB.
- ``test:drift-crossing`` A master drifting at 2 ppm across the wrap (code 121 to 7 and back): ERLE 38.4 and
  35.4 dB after the two slips, no link loss, one symbol error, SNR 30.0 dB. With the earlier tracking gears (shift 16, a time constant of about 160,000
  symbols at G = 0.61) the taps barely moved over the 17 codes and the ERLE was 10.4 and 14.1 dB, and
  before the tail gain's error was bounded it was 38.2 and 23.9 dB. The tail gain is no longer the cause.
  It is -0.165 after both slips, and after the second slip the best tail gain for the snapshot taps
  (-0.147) gives 35.4 dB as well. The wrap hysteresis is the main cause now. It holds the code at 127 until the phase is 8 codes beyond and then walks 8 codes
  at once, a step of about -12 dB of the echo. With the full-duplex hysteresis set to 0 in a run with the
  earlier settling time of 2,000 symbols, so that the dead band alone guarded the wrap, the taps with the
  best tail gain gave 34.7 dB after the second slip instead of 28.2 dB.
- ``test:drift-revolutions`` (``make accept``) Eight slips at one code per 1,000 symbols: ERLE 34.5 to 40.6 dB
  after the slips against 40 dB (met after one of them). No link loss, 3 symbol errors (at most 32
  allowed), SNR 28.4 dB over the run. The tail gain stays between -0.179 and -0.170 against a best of
  about -0.148 (it was -0.503 to +0.051, with ERLE 25.7 to 39.1 dB, before its error was bounded). At this
  rate the taps lag the drift by about 5 codes, about -16 dB of the echo, so the ERLE can only return once
  the drift stops. The earlier tracking gears gave 3 link losses and an SNR of 12.8 dB.

All 32 ERLE runs of ``make accept`` with the real coupling corner 20 % above (``corner_p20``) or below
(``corner_m20``) the programmed one were run on this tree, as single make targets. Taps and tail came within
-44.6 to -55.8 dB of the applied echo in all of them, and the ERLE was 41.1 to 52.5 dB in 30. The slave on
``len01_con2`` misses the ERLE for the reason given for ``erle-slave-len01_con2`` above.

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
- Equalizer optimum on long cables. Use case 1 compares the RTL with the model started from the RTL's own
  snapshot, and that comparison is met within 0.3 dB. Against a least-squares fit of the same FFE and DFE
  structure on the same samples, though, the RTL's steady state is 1.4 to 4.7 dB lower, most on the 15 m
  profiles (``slave-len15_con4``: 24.0 dB against 28.5 dB). The postcursor ISI can be split between FFE
  postcursor taps and DFE taps, and the loops move along that split very slowly. The model itself, started
  from the restart defaults, stays at 26.0 to 26.6 dB there. The 21 dB target is met with about 3 dB of margin
  on the longest cables.

Features and tests not run
--------------------------

- ``make accept`` has not been run in full on this tree. Its ERLE runs with the corner 20 % off were run (see
  above); its use case 1 cases at 1e6 symbols were run on an earlier build only for ``steady-slave-len07_con4``
  and ``steady-master-len15_con4`` (both on target); the 1e6-symbol ``ppm`` and ``test-top-disturb-long``
  runs and ``drift-slow`` were not run. ``drift-revolutions`` was run alone (see above).
- The tail gain's normalized step, the floor of that normalization and the bound on its error came from
  simulation after the design review of the tail section, and have had no review of their own. The error
  bound has not been through ``make synth``, ``make coverage`` or ``make mutants``.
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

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
- ``test:holdover-p1`` With the partner's holdover error at its limit of one code (DR-7), the ERLE of the echo
  taps and the tail section against the applied echo in window 4 is 31.2 dB against 40 dB (26.8 dB before the
  training wander floor). SNR (31 dB) and code changes (0 per 1e5 symbols) are on target. The figure was 35.5
  dB with the earlier, unnormalized step of the tail gain, so the tail gain's tracking step is the first
  suspect. Not investigated further.
- ``test:holdover-m1`` Same as ``holdover-p1``, 31.8 dB (27.0 dB before the floor).
- ``test:role_change-p200`` After the slave at +200 ppm loses the link and restarts as master, the cold start is
  as specified and the link returns 101,900 symbols after the schedule restart, but ``TRAIN_FAIL.SEARCH`` is
  set and one extra retrain starts about 30 symbols into window 2. The sequencer's search check during a role
  change has not been investigated.
- ``test:role_change-m200`` Same as ``role_change-p200``.
- ``test:drift-wander`` A 4-code sinusoidal wander of the round trip with a period of 1e5 symbols: the sampling
  phase lags by up to 4.07 codes against the test's own bound of 3 codes (the dead band plus half a code, not
  a requirement figure), and the ERLE is 36.5 dB. No link loss or symbol error.
- ``test:drift-crossing`` A master drifting at 2 ppm across the wrap: ERLE 10.4 and 14.0 dB after the two
  slips. At this rate the round trip moves one code every 3,900 symbols and every code step moves the echo by
  about -37 dB of the echo, which the tracking gears cannot follow. No link loss.
- ``test:drift-revolutions`` (``make accept``) At one code per 1,000 symbols the tracking gears cannot follow
  either: on an earlier build 3 link losses, slicer SNR 12.8 dB and ERLE 28.9 and 25.6 dB after the first
  slips. Not rerun on this tree.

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

- ``make accept`` has not been run in full on this tree. Its 32 ERLE runs with the corner 20 % off were run
  one by one (see above); its use case 1 cases at 1e6 symbols were run on an earlier build only for
  ``steady-slave-len07_con4`` and ``steady-master-len15_con4`` (both on target); the 1e6-symbol ``ppm``, ``test-top-disturb-long`` and
  ``test-top-drift-long`` runs were not run.
- The tail gain's normalized step came from simulation after the design review of the tail section, and has
  had no review of its own.
- After a 20 dB burst that still covers the start of window 1, the slave locks about 29 codes from its usual
  phase and does not qualify in that schedule, so ``link_ok`` returns only after the next schedule restart
  (about 233k symbols after the burst, 102k after the restart, inside the 150,000 of the specification).

Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target. Figures were taken from ``make test`` on this tree unless a line says otherwise.

Failing tests
-------------

The first five are the echo-tap check of ``test-top-erle`` at the three slowest coupling corners (4, 8 and
20 kHz). There the tail gain and the training wander loop share the low-frequency residual, and the wander
loop removes most of the slow error that should drive g, so g settles away from the applied tail while the 80
taps stay within -37 to -59 dB of the applied response. The ERLE, which counts the wander correction, meets
40 dB in four of the five. The reference model shows the same: with its wander loop off, g reaches the
least-squares fit within 7,000 symbols.

- ``test:erle-master-len01_con2`` Taps and tail against the applied echo -20.2 dB (target -35 dB), 4 kHz.
- ``test:erle-slave-len01_con2`` ERLE 38.2 dB against 40 dB and taps and tail -19.7 dB, 4 kHz.
- ``test:erle-master-len12_con2`` Taps and tail -31.3 dB, 8 kHz.
- ``test:erle-slave-len12_con2`` Taps and tail -29.4 dB, 8 kHz.
- ``test:erle-slave-len05_con2`` Taps and tail -34.1 dB, 20 kHz.
- ``test:holdover-p1`` With the partner's holdover error at its limit of one code (DR-7), the ERLE of the echo
  taps and the tail section against the applied echo in window 4 is 26.8 dB against 40 dB. SNR (31 dB) and
  code changes (0 per 1e5 symbols) are on target. The figure was 35.5 dB with the earlier, unnormalized step
  of the tail gain, so the tail gain's tracking step is the first suspect. Not investigated further.
- ``test:holdover-m1`` Same as ``holdover-p1``, 27.0 dB.
- ``test:role_change-p200`` After the slave at +200 ppm loses the link and restarts as master, the cold start is
  as specified and the link returns 101,900 symbols after the schedule restart, but ``TRAIN_FAIL.SEARCH`` is
  set and one extra retrain starts about 30 symbols into window 2. The sequencer's search check during a role
  change has not been investigated.
- ``test:role_change-m200`` Same as ``role_change-p200``.
- ``test:drift-wander`` A 4-code sinusoidal wander of the round trip with a period of 1e5 symbols: the sampling
  phase lags by up to 4.07 codes against the test's own bound of 3 codes (the dead band plus half a code, not
  a requirement figure), and the ERLE is 37.0 dB. No link loss or symbol error.
- ``test:drift-crossing`` A master drifting at 2 ppm across the wrap: ERLE 10.4 and 14.1 dB after the two
  slips. At this rate the round trip moves one code every 3,900 symbols and every code step moves the echo by
  about -37 dB of the echo, which the tracking gears cannot follow. No link loss.
- ``test:drift-revolutions`` (``make accept``) At one code per 1,000 symbols the tracking gears cannot follow
  either: on an earlier build 3 link losses, slicer SNR 12.8 dB and ERLE 28.9 and 25.6 dB after the first
  slips. Not rerun on this tree.

The ERLE runs of ``make accept`` with the real coupling corner 20 % above (``corner_p20``) or below
(``corner_m20``) the programmed one, listed below, miss at the slow corners for the same reason and more so,
because a pole that is 20 % off leaves part of the tail to the wander loop.

- ``test:erle-master-len01_con2-corner_m20`` ERLE 40.5 dB (met), 80 taps -40.2 dB, taps and tail -23.9 dB in the model.
- ``test:erle-master-len01_con2-corner_p20`` ERLE 40.2 dB (met), 80 taps -39.6 dB, taps and tail -20.0 dB in the model.
- ``test:erle-master-len05_con2-corner_p20`` ERLE 44.2 dB (met), 80 taps -52.9 dB, taps and tail -31.8 dB in the model.
- ``test:erle-master-len12_con2-corner_m20`` ERLE 48.1 dB (met), 80 taps -65.7 dB, taps and tail -32.3 dB in the model.
- ``test:erle-master-len12_con2-corner_p20`` ERLE 49.6 dB (met), 80 taps -62.1 dB, taps and tail -30.8 dB in the model.
- ``test:erle-slave-len01_con2-corner_m20`` ERLE 38.4 dB, 80 taps -38.2 dB, taps and tail -22.7 dB in the model.
- ``test:erle-slave-len01_con2-corner_p20`` ERLE 38.2 dB, 80 taps -37.5 dB, taps and tail -19.2 dB in the model.
- ``test:erle-slave-len05_con2-corner_p20`` ERLE 41.3 dB (met), 80 taps -49.0 dB, taps and tail -27.8 dB in the model.
- ``test:erle-slave-len12_con2-corner_p20`` ERLE 47.6 dB (met), 80 taps -57.0 dB, taps and tail -28.5 dB in the model.

The other 20 of the 32 mismatched-corner cases met both targets. ``slave-len12_con2-corner_m20``,
``slave-len15_con3-corner_m20`` and ``slave-len15_con4-corner_m20`` did not finish in the run we made and have no
figure.

Missed targets
--------------

- Area. ``make synth`` gives 134,246 cells and 12,609 flops against the plan's 60k to 90k. The echo canceller
  is 67,377 cells and 7,313 flops with its tail section, 842 per tap against at most 740. Two tries were made:
  the chain now adds coefficients rounded to 4 fraction bits with no third operand (about 266 cells per
  stage instead of 515), and the coefficient bank builds its operand, slip shift, clamp, restart and force as
  one AND-OR per bit (428 cells per tap instead of 486). The rest of the bank is the update adder, the 24 flops
  of each tap and the snapshot shadow with its enable multiplexers. The FFE is 31.8k cells against about 13k.
- Layout. ``make pnr`` now lays out the units one at a time, because no top the parameters allow is near 40k
  cells (49,751 at 4 echo, 4 FFE and 4 DFE taps). The DFE and slicer came first. When these figures were taken
  its detailed routing had ended iteration 0 with 26,152 violations, usual for a first pass, and was in
  iteration 1. At global routing it had 21,545 cells, 259,521 um2 at 49.6 % utilization, +0.54 ns of setup and
  +0.21 ns of hold slack (worst of both corners, parasitics estimated from the global route). Timing recovery,
  the front end and the echo canceller at 4 taps were queued behind it and have not been run, and no unit has a
  routed sign-off or routed-netlist reset check yet. On this shared machine the router's pin access alone took
  27 minutes of the global routing step. Note also that the stock flow's synthesis gives many more cells than
  ``make synth``: 17,607 for the DFE and slicer once its buffers are removed, against 11,666, and 168,751 with
  buffers for the reduced top, against 72,208 from the ``make synth`` recipe. The reason has not been looked
  into.
- Hold before clock-tree synthesis. ``make synth`` reports -0.158 ns of hold slack (TNS -720 ns) at the fast
  corner on flop-to-flop paths with ideal clocks and 0.3 ns of uncertainty. In the DFE and slicer layout,
  clock-tree synthesis added 1,564 hold buffers and left +0.20 ns, the flow's hold margin. Setup slack at
  the slow corner is +1.15 ns in ``make synth``.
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
  and ``steady-master-len15_con4`` (both on target); the 1e6-symbol ``ppm``, ``test-top-disturb-long`` and
  ``test-top-drift-long`` runs were not run.
- The tail gain's normalized step came from simulation after the design review of the tail section, and has
  had no review of its own.
- After a 20 dB burst that still covers the start of window 1, the slave locks about 29 codes from its usual
  phase and does not qualify in that schedule, so ``link_ok`` returns only after the next schedule restart
  (about 233k symbols after the burst, 102k after the restart, inside the 150,000 of the specification).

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

- ``test:steady_short-slave-len01_con2`` RTL 34.17 dB against 33.32 dB for the model from the restart
  defaults (+0.84 dB, target within 0.5 dB). On the recording before the gear change, 1,000 blind lines gave
  33.75 dB.
- ``test:steady_short-slave-len05_con2`` RTL 32.05 dB against 31.05 dB for the model from the restart
  defaults (+1.00 dB), as ``slave-len01_con2``.
- ``test:steady_short-slave-len03_con3`` RTL 31.08 dB against 32.01 dB for the model from the restart
  defaults (-0.93 dB), least-squares optimum 33.17 dB. The RTL gained 1.2 dB from the gear change.
- ``test:steady_short-slave-len12_con2`` RTL 30.71 dB against 31.22 dB for the model from the restart
  defaults (-0.51 dB), as ``slave-len03_con3``.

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
  and ``steady-master-len15_con4`` (both on target); the 1e6-symbol ``ppm``, ``test-top-disturb-long`` and
  ``test-top-drift-long`` runs were not run.
- The tail gain's normalized step came from simulation after the design review of the tail section, and has
  had no review of its own.
- After a 20 dB burst that still covers the start of window 1, the slave locks about 29 codes from its usual
  phase and does not qualify in that schedule, so ``link_ok`` returns only after the next schedule restart
  (about 233k symbols after the burst, 102k after the restart, inside the 150,000 of the specification).

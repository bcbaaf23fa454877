Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target. Figures were taken from ``make test`` on this tree unless a line says otherwise.

Failing tests
-------------

- ``test:erle_wander_floor-slave-1500`` ERLE 39.15 dB against 40 dB on ``len01_con2`` with the line's corner
  moved to 1.5 kHz (K1 = 13). The echo is the same 28.7 LSB rms as in ``erle-slave-len01_con2`` and the
  residual 0.316 LSB rms, so the testbench's rounding floor of that case applies here too. The 80 taps are
  -55.9 dB from the applied response, and the model's checks pass (taps and tail -42.3 dB, ERLE of taps,
  tail and wander 51.2 dB). The master runs at both moved corners pass.
- ``test:erle_wander_floor-slave-300`` Same at 300 Hz (K1 = 15): ERLE 38.97 dB, residual 0.323 LSB rms, taps
  -55.0 dB, and in the model taps and tail -35.8 dB and ERLE 50.0 dB.
- ``test:drift-wander`` A 4-code sinusoidal wander of the round trip with a period of 1e5 symbols: ERLE
  35.1 dB against 40 dB, with the snapshot's tail gain at -0.281 against a best of about -0.149 (the cause of
  ``holdover-p1``). The sampling phase stays within 2.58 codes against the dead band's bound of 3.03 codes,
  with 18 code moves, no link loss and no symbol error. With the earlier dead band of 2 the phase lagged by
  4.07 codes and the ERLE was 37.6 dB with 10 code moves.
- ``test:drift-slow`` (``make accept``) A drift of 0.05 ppm over 1e6 symbols: ERLE 29.8 dB against 40 dB at
  the end, with the tail gain at +0.104 against a best of about -0.148. The sampling phase stays within
  1.91 codes against the bound of 2.03 codes (3.73 codes with the earlier dead band of 2), with 5 code moves,
  no link loss, no symbol error and an SNR of 31.2 dB.
- ``test:drift-crossing`` A master drifting at 2 ppm across the wrap (code 121 to 7 and back): ERLE 39.6 and
  38.0 dB after the two slips, no link loss, one symbol error, SNR 30.8 dB. In full duplex the crossing is
  now a single code step. With the earlier hysteresis in full duplex the code walked 8 codes at once at each
  crossing and the ERLE was 38.2 and 23.9 dB. After the second slip the tail gain (-0.150) is close to its
  best value (about -0.143), so that miss does not come from the tail gain. We have not split it further.
- ``test:drift-revolutions`` (``make accept``) Eight slips at one code per 1,000 symbols: ERLE 23.5 to 38.8 dB
  after the slips against 40 dB, with the tail gain between -0.553 and +0.091 against a best of about
  -0.148. No link loss, 4 symbol errors (at most 32 allowed), SNR 28.9 dB over the run, slips as planned. At
  this rate the taps lag the drift by about 5 codes, about -16 dB of the echo, so the ERLE can only return
  once the drift stops. With the hysteresis still active in full duplex the run gave 25.7 to 39.1 dB, and
  the earlier tracking gears gave 3 link losses and an SNR of 12.8 dB.

All 32 ERLE runs of ``make accept`` with the real coupling corner 20 % above (``corner_p20``) or below
(``corner_m20``) the programmed one were run as single make targets on a build before the tail gain's error
bound (DR-21), while the ERLE was still taken on the slicer input. Taps and tail came within -44.6 to -55.8 dB of the applied echo in all of them,
and the ERLE was 41.1 to 52.5 dB in 30. The two slave runs on ``len01_con2`` were run again with the ERLE at
the echo subtraction and now pass (46.3 dB for ``corner_m20`` and 45.9 dB for ``corner_p20``, against 39.3 and
39.2 dB on the slicer input). The other 28 have not been run with the new measurement.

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
- The tail gain's normalized step, the floor of that normalization and the bound on its error came from
  simulation after the design review of the tail section, and have had no review of their own. The error
  bound has not been through ``make synth``, ``make coverage`` or ``make mutants``.
- The timing loop's gears 1 to 3 can hold a wrong frequency while the FFE and the DFE adapt along with the
  turning code. After the 20 dB burst of ``loss_burst`` over the start of window 1, a frequency limit of
  305 ppm left the slave at about -240 ppm until the next schedule, and a limit of 427 ppm at the limit.
  The default limit of 244 ppm sits just above that state, and with it the slave pulls in during gear 3 and
  qualifies in the same schedule (102,523 symbols after the burst, and 102,486 and 102,493 with two other
  seeds, against 232,548 without a limit). The sequencer still cannot tell the clipped burst from a far
  end, so a disturbance of another shape could find the same state. The figures with limits of 5 and 7 come
  from diagnostic builds with a trace of the loop frequency, which is not part of the suite.

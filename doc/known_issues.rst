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
  runs were not run. ``drift-slow`` and ``drift-revolutions`` were run alone (see above).
- The tail gain's normalized step came from simulation after the design review of the tail section, and has
  had no review of its own.
- The timing loop's gears 1 to 3 can hold a wrong frequency while the FFE and the DFE adapt along with the
  turning code. After the 20 dB burst of ``loss_burst`` over the start of window 1, a frequency limit of
  305 ppm left the slave at about -240 ppm until the next schedule, and a limit of 427 ppm at the limit.
  The default limit of 244 ppm sits just above that state, and with it the slave pulls in during gear 3 and
  qualifies in the same schedule (102,523 symbols after the burst, and 102,486 and 102,493 with two other
  seeds, against 232,548 without a limit). The sequencer still cannot tell the clipped burst from a far
  end, so a disturbance of another shape could find the same state. The figures with limits of 5 and 7 come
  from diagnostic builds with a trace of the loop frequency, which is not part of the suite.

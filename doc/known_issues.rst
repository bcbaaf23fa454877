Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A failing test
is listed by a line that starts with its name in the form ``test:NAME``, followed by each check it is known
to miss in the form ``check:TEXT``. TEXT is the check as the test prints it after ``FAIL:``, with ``#``
standing for each number (``check:erle_db #, target >= 40 dB``). A test that misses several checks prints
them on one line, separated by semicolons, and each of them must be listed. A model check that runs after
the simulation is named by its title and its ``MISS`` line (``check:check-steady: RTL - model SNR: # dB,
target within +/-0.5 dB``).

The test still runs in ``make test`` and is reported as known, without failing the run, when it printed
its verdict, stopped normally and failed on the listed checks and on no other. A failed check that is not
listed, a bound assertion, a missing verdict or a listed check that passed fails the test. A line in the
form ``target:NAME`` marks a check target as a known failure. Figures were taken from ``make test`` on this
tree unless a line says otherwise.

Failing tests
-------------

- ``test:leak-slave-len15_con3`` ``check:erle_db #, target >= 40 dB`` ERLE at the echo subtraction 27.7 dB in
  full-duplex tracking against 40 dB, with leakage on at the specified setting and with leakage off alike, and
  the model's own estimate on the same samples gives the same figure. On the tree where this figure was taken
  the slave had no dead band, and its code moved 13,448 times in 1e5 symbols with a net of 0, and the best
  fixed fit of 80 taps and the tail to the recorded echo reaches only 41.3 dB (76.3 dB for the master). The
  code is not what limits the figure, though. A build with the full-duplex rules of the timing recovery
  document, in which the slave's code did not move over the record, gave 27.5 dB, and the best fixed fit to
  its echo reached 74.0 dB. The canceller had not converged: g went from -8,607 to -7,832 over the record
  against about -1,558 for the fit, and the model run from the same snapshot follows the RTL within 10.3 LSBs.
  This is the slave's short echo training described under equalizer optimum. SNR 26.5 dB, no symbol error.
- ``test:leak-slave-len01_con2`` ``check:erle_db #, target >= 40 dB`` ERLE at the echo subtraction 36.2 dB
  against 40 dB, 35.9 dB with leakage off. The estimate alone gives 38.4 dB, and the code moved 386 times with
  a net of 0 (36.1 dB with 3 moves under the full-duplex rules of the timing recovery document). The offset
  correction is the only correction that moves in tracking, and the model's offset loop run on the recorded
  samples from the RTL's word reproduces the RTL's offset in every line. With the same loop giving fractional
  SAMPLE values the figure is 36.4 dB as well, so the whole SAMPLE units are not the cause. The loop follows
  the whole corrected sample, far end included, at shift 15 and moves by 0.24 LSB rms. At shift 17 the same
  record gives 38.2 dB, still short because of the estimate. SNR 34.3 dB, g within 0.7 LSB of the model.
- ``test:leak-master-len01_con2`` ``check:erle_db #, target >= 40 dB`` ERLE at the echo subtraction 39.0 dB
  against 40 dB, 38.9 dB with leakage off. The estimate alone gives 41.0 dB. As for the slave, fractional
  offset values give 39.2 dB, and a slower offset loop gives 40.8 dB at shift 17 and 41.0 dB at shift 19. SNR
  34.4 dB, g within 0.6 LSB of the model.
- ``test:leak-slave-len05_con2-p200`` ``check:erle_db #, target >= 40 dB`` ERLE at the echo subtraction 37.7
  dB against 40 dB with the far end at +200 ppm, over the last 20,000 of 60,000 symbols. The model's estimate
  alone gives 38.2 dB. The code moved 1,542 times, every step downward, against the 1,536 that the frequency
  offset needs. The same case at 0 ppm with a record of 1e5 symbols, run outside the suite, gave 37.6 dB with
  5,565 code moves and a net of -1, and under the full-duplex rules of the timing recovery document the +200
  ppm case gave 38.0 dB with the same steps. So the steps that the offset needs are not what limits the
  figure. SNR and g comparison met.
- ``test:leak-slave-len05_con2-m200`` ``check:erle_db #, target >= 40 dB`` ERLE at the echo subtraction 37.8
  dB against 40 dB with the far end at -200 ppm. The model's estimate alone gives 38.2 dB, and the code moved
  1,543 times, every step upward (1,536 needed). Under the full-duplex rules of the timing recovery document
  it gave 38.1 dB. SNR and g comparison met.

- ``test:drift-crossing`` ``check:ERLE # dB after slip #`` A master drifting at 2 ppm across the wrap (code
  121 to 7 and back): ERLE 39.57 dB after the forward slip and 40.42 dB after the backward one, 20,000 symbols
  after each, no link loss, one symbol error (8 allowed), under the full-duplex rules with the held frequency
  and the dwell. Before them it gave 40.3 and 38.1 dB. On the tree before the symmetric rounding and the tail
  gain's new leak it gave 40.6 and 38.4 dB with no symbol error, and the tail gain was -0.164 after both
  slips, near its best value (about -0.143). In full duplex a crossing is now a single code step. With the
  earlier hysteresis in full duplex the code walked 8 codes at once at each crossing, and before the tail
  gain's error was bounded the ERLE was 38.2 and 23.9 dB. What limits the figure after the backward slip has
  not been split further.
- ``test:drift-revolutions`` ``check:ERLE # dB after slip #`` (``make accept``, last run on the tree before
  the symmetric rounding and the tail gain's new leak) Two net code revolutions each way (eight slips) at one
  code per 1,000 symbols, with 20,000 symbols of standstill after each slip: ERLE 36.1 to 39.1 dB after the
  slips against 40 dB, tail gain -0.174 to -0.167. No link loss, 4 symbol errors (at most 32 allowed), SNR
  29.3 dB over the run, slips as planned. At this rate the taps lag the drift by about 5 codes while it runs,
  about -16 dB of the echo, and 20,000 symbols do not bring the figure back to 40 dB. Before the tail gain's
  error was bounded and the hysteresis was taken out of full duplex the run gave 25.7 to 39.1 dB, and the
  earlier tracking gears gave 3 link losses and an SNR of 12.8 dB.
- ``test:loss_burst-p200`` ``check:FREQ up to # ppm from the far end's # ppm after the relink`` The slave at
  +200 ppm loses the link after the burst (546 symbols) and relinks within the figures (``link_ok`` 101,887
  symbols after the schedule restart), but the frequency it holds in full-duplex tracking after the relink is
  -199.00 ppm, 0.96 ppm from the far end's -199.96 ppm, against the 0.2 ppm of the tracking gear. At the first
  link of the same run ``FREQ`` read -199.80 ppm. The acquisition of the retrain hands full-duplex tracking a
  frequency that gear 3 has not settled, and the slave's nudge takes back about 0.24 ppm per dead-band step,
  so the test reads the error before it is gone. How long the error lasts after the relink has not been
  measured.
- ``test:loss_burst-m200`` ``check:FREQ up to # ppm from the far end's # ppm after the relink`` The same at
  -200 ppm: relink 101,887 symbols after the schedule restart, and the frequency held after it is 202.15 ppm
  against 200.04 ppm (2.35 ppm off). At the first link ``FREQ`` read 200.23 ppm.
- ``test:sweep-burst-w1-20000-slave-m200`` ``check:FREQ up to # ppm from the far end's # ppm after the relink`` The
  slave at -200 ppm under the 20,000-symbol burst in window 1 qualifies in the same schedule, with no loss,
  but enters full-duplex tracking with ``FREQ`` at 141.3 ppm against the far end's 200.04 ppm, and the slave's
  nudge has brought it only to 150.4 ppm (49.6 ppm off, and up to 57.8 ppm off over the check after the
  relink) by the end of the record. Its acquisition reached ACQ_DD under the burst, so no training failure
  cleared the integrator, and gears 1 to 3 held the frequency in the trap that the frequency limit section of the
  timing recovery document describes, inside the window of +/-244 ppm around 0. The sequencer cannot tell this
  state from a settled pull-in. With the RTL before the nudge the link came up with ``FREQ`` between 76 and
  216 ppm, and before the clip window was centred on the held frequency at 137.7 ppm. The link carries correct
  data in this state. With the test's hold after the link made 60,000 symbols long and the PCS monitor and the
  recorder on, a run outside the suite on this tree gave no symbol error in 60,840 symbols, a slicer SNR of
  28.2 dB, and ``FREQ`` at 193.0 ppm (7.0 ppm off) at the end.

All 32 ERLE runs of ``make accept`` with the real coupling corner 20 % above (``corner_p20``) or below
(``corner_m20``) the programmed one were run as single make targets on a build before the tail gain's error
bound (DR-21), while the ERLE was still taken on the slicer input. Taps and tail came within -44.6 to -55.8 dB of the applied echo in all of them,
and the ERLE was 41.1 to 52.5 dB in 30. The two slave runs on ``len01_con2`` were run again with the ERLE at
the echo subtraction and now pass (46.3 dB for ``corner_m20`` and 45.9 dB for ``corner_p20``, against 39.3 and
39.2 dB on the slicer input). The other 28 have not been run with the new measurement.

Missed targets
--------------

- Area. ``make synth`` gives 136,730 cells and 12,909 flops against the plan's 60k to 90k. The echo canceller
  is 67,382 cells and 7,455 flops with its tail section and slip correction, 842 per tap against at most 740.
  Two tries were made:
  the chain now adds coefficients rounded to 4 fraction bits with no third operand (about 266 cells per
  stage instead of 515), and the coefficient bank builds its operand, slip shift, clamp, restart and force as
  one AND-OR per bit (428 cells per tap instead of 486). The rest of the bank is the update adder, the 24 flops
  of each tap and the snapshot shadow with its enable multiplexers. The FFE is 31.1k cells against about 13k.
- Layout. ``make pnr`` lays out the seven units one at a time (see the README), because no top the parameters
  allow is near 40k cells. The echo canceller at 4 taps, the timing recovery, the FFE at 8 taps, the front
  end, the sequencer and the register bank are signed off on this tree's RTL and constraints. The DFE and
  slicer is not. The runs were made on a shared 8-core machine, two to five cores each and up to four at a
  time, next to test builds.

  - DFE and slicer. Its earlier sign-off (tree 601bb39) came from RTL before the shared step scaler and from
    port delays taken from the ideal edge, so it was taken out of the README's table. The run on this tree's
    RTL (tree a48faac, two cores) had +0.02 ns of setup slack after global routing (estimated parasitics) and 1,387 hold
    buffers from clock-tree synthesis. Detailed routing ended iteration 0 with 12,691 violations and was
    stopped in iteration 1, after about an hour, to give its cores to the other units, so it gave no
    sign-off figure. The earlier run needed 27 iterations, and eight Metal3 spacing violations stayed until
    iteration 26. Its wrapper has no chip port, so the chip-port delays do not change its constraints.
  - Echo canceller at 4 taps. Signed off on its two-window slip correction (tree 5f10296, five cores, 41
    minutes). It runs with a setup margin of 1.0 ns (README), and the rounding of a backward slip's new tap
    79 comes from a second sum beside g's update (echo canceller document, Implementation). Paths from the
    loop and configuration ports into the taps' and g's adders and the tail recursion remain the unit's
    slowest. The worst at sign-off is +0.88 ns, into the tail's product sign.
  - Register bank. Signed off in its third run (tree 5ce734c, three cores, about two hours), with hold repair
    at a budget of 50 % of the instances (``syn/hold_buffers.tcl``). Detailed routing needed seven iterations
    (14,429, 8,692 and 8,018 violations after the first three, 0 after the seventh). It has 2,950 hold
    buffers, where clock-tree synthesis of the second run added 335. The APB inputs now keep the 0.5 ns
    minimum delay of chip ports, where the second run had 0.85 ns, and whether that accounts for the
    difference was not checked. The first run stopped in clock-tree synthesis with RSZ-0060 at the
    resizer's budget of 20 %.
  - Port delays of the unit layouts. A tree's insertion delay at the fast corner is about half of that at
    the slow corner, so the unit port delays take one figure per corner (README). The signed-off units have
    mean insertion delays of 0.42 to 0.70 ns at the slow and 0.19 to 0.33 ns at the fast corner, inside the
    0.30 ns margin of 0.65 and 0.35 ns. Internal hold repair stays large (946 buffers in the 8-tap FFE,
    1,010 in the timing recovery), because every short flop-to-flop path must cover the 0.3 ns uncertainty
    and the 0.2 ns hold margin.
  - Front end. The first run (tree 6306796) missed setup by -0.26 ns on the path from ``cfg_ec``
    (``tail_k1``) through the wander training floor. The floor is now registered, the training step is
    scaled at the floor and at the shift in parallel, and the slicer correction has its own scaler (front end
    document, Size). The second run signed off with +0.12 ns at the slow corner, although global routing
    had left -0.52 ns (estimated parasitics) on the offset and wander accumulators, fed from the loop shift
    ports. Those paths have the shape of every loop's update, so they are the first to watch.

  The gate-level testbench connects the routed netlists by port name and does not use the flat-port
  adapters, because Icarus Verilog 13 does not take interface ports.

  The global routing step of the DFE and slicer took 27 minutes, nearly all of it pin access on one thread,
  and detailed routing spent about 20 minutes on pin access again before its first iteration.
- Hold before clock-tree synthesis. ``make synth`` reports -0.158 ns of hold slack (TNS -736 ns) at the fast
  corner on flop-to-flop paths with ideal clocks and 0.3 ns of uncertainty. In the DFE and slicer layout,
  clock-tree synthesis added 1,564 hold buffers and left +0.20 ns, the flow's hold margin. Setup slack at
  the slow corner is +1.43 ns in ``make synth``.
- Equalizer optimum. Use case 1 reports the RTL against the least-squares fit of the same FFE and DFE
  structure on the same samples, without a target. On this tree ``make test-top-steady`` gives 0.5 to 4.6 dB
  below it, most on ``slave-len15_con4`` (24.0 dB against 28.6 dB). The fit has no slicer wander correction
  and no step noise, and the remaining gap is the slow direction along which FFE postcursor taps and DFE taps
  share the postcursor ISI (see the FFE document). On ``slave-len15_con4`` most of the gap is the tail gain g
  rather than the equalizer. The slave has a single echo-training window (window 2, 40,000 symbols in the
  testbench's schedule), and g leaves it at -12.2 SAMPLE. In that window g swings from +17.0 to -14.4 SAMPLE
  and is still on its way back when the window ends. The NumPy model's echo training (``echo-model``) on this
  profile is not settled after 40,000 symbols either. On three seeds it leaves g at -0.95 to -2.29 LSB (-3.8
  to -9.2 SAMPLE), against -0.72 LSB after 120,000 symbols. A least-squares fit of the echo and tail on the
  same record gives -2.85 SAMPLE, and the master's second training window takes its own g on this profile from
  -12.0 to -2.4 SAMPLE. In full duplex the slicer error moves the slave's g towards the fit at g's tracking
  step, which DR-21 set to 2^-4 of the normalized one (offset +4). That offset alone took the case from 27.5
  to 24.0 dB in ``make test-top-steady``. With an offset of 0, g reached -3.3 SAMPLE by the end of the record
  and the SNR per 10,000 symbols was 27.4 to 28.1 dB over the last 50,000. With the offset of 4, g is still at
  -10.3 SAMPLE at the end and the SNR climbs from 22.5 to 24.9 dB. The sampling phase (code 61 to 62) and the
  sequencer's state times are the same in both runs, so the equalizer heads for the same point, only more
  slowly. In the run of 1e6 symbols (``steady-slave-len15_con4`` of ``make accept``) the SNR per 1e5 symbols
  rises from 23.6 to 28.0 dB and the case passes at 26.7 dB, 0.02 dB below the model. The model run from the
  restart defaults keeps the RTL's g and uses the same step, which is why it loses as much. The build with
  only the new FFE and DFE shifts gave 25.6 dB with the earlier echo tracking gears (shifts 12 to 16), whose
  last gear at shift 16 and offset +1 gives g about the present step. Merged with the tracking gears at shift
  11 the shifts gave 27.6 dB, and the timing dead band, the frequency limit and the window-1 rule together
  moved the figure by 0.01 dB. The same test with seeds 22 and 23 loses as much (24.1 and 24.6 dB against 27.9
  and 28.1 dB with the offset of 0) and ``slave-len15_con3`` loses 1.4 dB (26.8 against 28.2 dB).
  ``slave-len12_con2`` (8 kHz corner) and ``master-len15_con4`` do not change. An offset of 2 gives 25.7 dB on
  ``slave-len15_con4`` and 27.3 dB on ``slave-len15_con3`` with ``drift-wander`` unchanged at 42.9 dB, but the
  ERLE of ``drift-crossing`` falls from 40.6 and 38.4 dB to 39.2 and 37.6 dB, because the master's g strays
  further (-0.18 against -0.16). A faster tracking step trades the master's ERLE for the slave's SNR early in
  the link. With window 2 set to 120,000 symbols in the steady test's schedule, g leaves training at -3.1
  SAMPLE and hardly moves in tracking, and the case gives 27.7 dB on this tree (27.5 to 28.1 dB per 10,000
  symbols from the start of the record). The fix belongs in the slave's echo training, which should leave g
  near its full-duplex value (a longer window 2 or a g that settles faster in training), and has not been
  made.

Features and tests not run
--------------------------

- CI time. On a clean clone of this tree (before its last document commits) with an empty HOME and an
  otherwise idle 8-core machine, ``.ci/run`` passed in 29.4 minutes and 184.8 core-minutes (179.5 user, 5.3
  system), against under 30 minutes and at most 190 core-minutes, so both figures are met with less than
  3 % to spare. The test runs took 101.4 core-minutes, ``drift-hold`` the longest at 146 s. The
  120-minute limit on a two-core machine was not measured.

- ``make accept`` was run in full once, on the tree before the loop changes of DR-17 to DR-24 and the new
  ERLE measurement. It gave 51 passed, 4 failed and 15 known: ``steady-master-len03_con3`` and
  ``steady-master-len10_con3`` missed the model comparison at 1e6 symbols (-0.57 and -0.53 dB),
  ``erle-slave-len12_con2-corner_m20`` missed taps and tail (-31.1 dB), and ``drift-slow`` missed (phase 3.73
  codes, ERLE 33.1 dB). None of it has been run on this tree, whose timing loop and loop steps differ. Of
  its new long forms, ``drift-hold-long`` (2e7 symbols, no ``FREQ`` change in 40,402 reads, 3.50 codes,
  ERLE 41.75 dB), ``drift-crossing-lock10-long`` and the four ``holdover_long`` cases passed on a build with
  the first full-duplex rules (before the nudge and the hysteresis of 3). The 16 ``restart_steady`` runs at
  1e6 symbols have never been run.
- The fixes of DR-25 to DR-28 were reviewed again (DR-35 to DR-44), and the rules that fixed those (the
  hysteresis of 3, the held dead band under ``freeze``, the slave's frequency nudge, the reload of the slave's
  frequency on every ACQ_TIMEOUT, since replaced by a clear in both roles after every failure, and the entry on
  the code of the same edge) were reviewed once more in the timing model. That review's seven findings are
  DR-45 to DR-51 in the design review. DR-49 to DR-51 needed no RTL change and are fixed, and DR-45 to DR-48 are open, with their
  cases and proposed fixes there. Two are medium. A slave that enters
  full-duplex tracking more than about 30 ppm off the far end, on the side where its sampling drifts early,
  slips whole UIs in the model (DR-45), and the slave's sweep across its dead band moves the master's round
  trip far enough that the master steps away from its trained echo 5 to 14 times in 1.5e6 symbols of a
  two-unit model run (DR-46). Neither has been run in RTL, because the top-level testbench's far end has no
  dead band. The two open low findings are a stale dwell count after a freeze (DR-47) and a fixed offset
  after the slave's entry (DR-48).
- A phase jump of the far end now also moves the slave's frequency, because every step of the dead band
  nudges it by 0.24 ppm. A jump of 3 codes against the frequency leaves up to 0.7 ppm that the later steps
  take back over about 32,768 symbols, with a few extra steps of the code on the way.
- With the dwell of 4,096 the stand-alone model still moved a still code in 1 and 3 of 100 runs of 1e5
  symbols at 0.3 X of filtered detector noise (Kd 0.75 and 0.85). The NumPy model gives at most 0.097 X on
  the profiles, where no run moved.
- No test writes ``EC_TAIL`` while the wander loop trains. Every test programs it after reset, so the
  cycle from which the training floor follows a new K1 (A + 2 under Requests that meet in the interface
  specification) is asserted by ``a_bw_train_step`` but never reached.
- The gate-level datapath test (``dv/gls/datapath.sh``, run by ``make gls`` and ``make pnr``) runs one master
  scenario with fixed coefficients and then tracking, 3,000 symbols in all. The sequencer's automatic
  training, the slave's rotating clock and the slips are not run on a netlist.
- In the full-duplex leakage runs the drift bound of the echo document is beyond the 24-bit range, so it
  cannot fail there. Only the comparison of g with the model sees a faulty leak of g (design review, DR-32).
- With the slow tracking step, g still moves in tracking (in ``drift-wander`` it ended at -0.111 against a
  best of about -0.149, while the run still met 42.9 dB). Some slow part of the slicer error correlates with the tail state u;
  its source was not found.
- In the ERLE runs, the estimate with the wander and offset corrections leaves slightly more residual echo
  than the estimate alone on several slave runs (47.5 against 46.2 dB on ``erle-slave-len01_con2``). On the
  full-duplex leakage records the same loss came from the offset loop following the whole corrected sample at
  shift 15, not from the whole SAMPLE units (``test:leak-master-len01_con2`` above), and a slower offset gear
  in tracking has not been tried in the RTL. Every ERLE case still meets 40 dB.
- The timing loop's gears 1 to 3 can hold a wrong frequency while the FFE and the DFE adapt along with the
  turning code. After the 20 dB burst of ``loss_burst`` over the start of window 1, a frequency limit of
  305 ppm left the slave at about -240 ppm until the next schedule, and a limit of 427 ppm at the limit.
  A training that then fails clears the frequency and its window centre, so the state does not pass to the
  next training (``test-top-relink``). A training that qualifies in that state keeps it.
  The default limit of 244 ppm sits just above that state, and with it the slave pulls in during gear 3 and
  qualifies in the same schedule (102,523 symbols after the burst, and 102,486 and 102,493 with two other
  seeds, against 232,548 without a limit). The sequencer still cannot tell the clipped burst from a far
  end, so a disturbance of another shape could find the same state. The figures with limits of 5 and 7 come
  from diagnostic builds with a trace of the loop frequency, which is not part of the suite.
- The disturbance sweep (``test-top-disturb-sweep-full``, in ``make accept``) runs on ``len07_con4`` at 0 ppm
  with one seed and one start per training window, 1,000 symbols into it. All 36 cases passed. Other
  profiles, crystal offsets, burst levels and burst positions are not in the suite. The master's
  20,000-symbol burst in window 3 is the case nearest its limit: its echo training ended in
  ``ECHO_TIMEOUT``, the schedule was lost, and ``link_ok`` returned 140,956 symbols after the burst against
  150,000.
- Three meetings of the interface document are not fully tested. An echo force meeting a slip shift is
  tested only in the unit testbench, the restart of the coarse search after ``FORCE_PI`` not at all, and of
  the ``MANUAL_MODE`` timing only the modes in A + 2, not the gear in A + 1 (test plan, resets and requests
  that meet).
- In manual mode with a quiet line and the AGC gain forced to its maximum, two TRAIN cycles of the AGC (from
  a ``MANUAL_MODE`` write in cycle A, so A + 2 and A + 3) raised one saturation count in ``CNT_SAT_FE``
  instead of two, and four raised three, while six raised five. The offset loop in the same probe updated in
  exactly the cycles the interface gives. The AGC's first TRAIN update may have a zero step, which the
  interface document does not state. This was seen in a probe outside the suite and has not been followed up.
- After the link returns, the disturbance sweep checks only that ``link_ok`` holds for 5,000 symbols and, at
  a far-end offset, ``FREQ`` against the far end. It counts no symbol errors and measures no SNR there.
- Two low findings of the design review on the rules of a failed training are open, with their cases and
  proposed fixes in the design review. At ``MSE_CFG.SHIFT`` = 0 the MSE flags of the fourth and fifth cycle
  after a preset still come from errors of before it (DR-53). A ``CTRL`` write that disables training or
  enters manual mode at the edge of a failure drops the failure, so ``clear_int`` does not pulse and the
  interface gives no outcome for that meeting (DR-55). Neither has a test.
- ``echo_quiet`` compares the energy average with ``FAR_END_THRESH`` / 2 and counts on the expected energy of
  independent symbols. Three cases of the design review's cycle model break that, with the echo and wander
  loops frozen and no far end, and what remains of them has no test. The average of a residual that spans many
  taps swings around its mean on random symbols (0.49 to 2.15 times at s = 7 for 80 taps falling by 0.9 per
  tap). The hold-off asks for a low energy over 8 x 2^s cycles, but a residual whose mean lies near or below
  ``FAR_END_THRESH`` / 2 can still swing above ``FAR_END_THRESH`` afterwards, and a single cycle of that ends
  window 3 or HOLDOVER before gear 3. In the model this happened at s = 5 and below, and with flat 80-tap
  residuals also at s = 7 (DR-61). A lower ``MSE_CFG.SHIFT`` written while ``echo_quiet`` is set multiplies
  the energy output, because the accumulator keeps its sum (DR-62). Ordered symbols, such as +1 in every cycle
  or alternating symbols after random ones, can lift a residual's energy far above that of independent symbols
  (DR-63). The review proposes a quiet threshold of ``FAR_END_THRESH`` / 8, a clear of both averages on a
  change of the shift, and a rule in the interface that the echo windows need scrambled symbols. None of these
  was made.
- With random ternary symbols ``echo_fed`` is almost never high at ``MSE_CFG.SHIFT`` of 2 or less, so the
  echo-training windows there end by their timeout, and at s = 3 ``echo_quiet`` rose later than 7,168
  cycles into the window in 2.2 % of the review model's runs.
- A slave's failure clears its frequency while its transmitter may still be on (window 2, or a
  QUALIFY_TIMEOUT in window 4), so its loop-timed transmitter stops following the far end's crystal until the
  next pull-in. The reviewer expects this to drop the master's link in window 4 at +/-200 ppm. It has not
  been shown, because the testbench's far end is a model with its own crystal and not a second block.
- In Verilator 5.052, ``back_to_back()`` of the APB bus-functional model called inside a loop drops the new
  ``psel``, so the second chained transfer gets no ``pready``. The new tests space their transfers by one
  idle cycle instead. Chained transfers written out one after another work, and no existing test chains
  inside a loop. Whether the model or the simulator causes it was not found.
- The dead-band case of the timing unit test passes with 9 code changes against a limit of 8.2, and the count
  depends on the absolute cycle of the run. Moving the case by 1,004 cycles gave 8 and a failure.
- The master's tracking bubble record holds at most one bubble, so a forward, backward and forward slip within
  p + 1 samples pairs the echo errors with symbols one sample off until the record empties. The echo
  estimate itself stays exact (``ec_slip_walk`` in ``test-ec``). The adaptation in such a walk has no test.
- Two wrapper inputs of the unit layouts come through logic in the register bank, not from a flop:
  ``dsp_rst_n`` (the chip's ``rst_n`` and the soft reset) and the ``*_read_index`` ports of the coefficient
  windows, decoded from ``paddr``. The units assume them at 4.65 ns like any other net between units, but in
  the routed register bank they arrive at 7.03 ns (``rst_n`` to ``dsp_rst_n``) and 7.96 ns (``paddr`` to
  ``ec_loop_read_index``) at the slow corner. The signed-off sequencer, front end and timing recovery have
  5.94, 7.13 and 5.54 ns of setup slack from their ``rst_n`` input, which covers the 2.4 ns, and the echo
  canceller at 4 taps has 4.22 ns from ``rst_n`` and 6.52 ns from ``loop_read_index``, which covers the 3.3 ns
  of its read index. The readback paths of the FFE and DFE were not checked against it, and no chip-level timing run covers
  these paths. On the hold side the register bank gives at least 1.62 ns, above the 0.85 ns assumed.
- ``syn/constraint.sdc`` sets an output delay on every port named ``timing_pi_code*``, which in the register
  bank's wrapper is an input. OpenSTA ignores it there with seven STA-0440 warnings.
- The echo canceller document states that a force of tap 79 in the cycle of a backward realignment keeps
  the estimate exact. ``ec_force`` checks only the tap's value, and the checker's direct form skips the 79
  cycles after any force, so no test in the suite checks that estimate. The design review's cycle model of
  the document (DR-58) checked 311,500 such estimates, none of them wrong, but it is not a test of the RTL.
  In ``ec_slip_walk``'s run with forces during the walk, 10,743 of 25,096 estimates are left to the checker
  and checked by neither.
- After a long WAIT on a silent line, ACQ_BLIND lasts only a few cycles. The MSE is preset at the training
  start, and while the slave waits in WAIT for the far end it decays on the small errors of the silent line,
  so it is already below ``DD_THRESH`` when ACQ_BLIND begins. In the qualification-timeout case of
  ``test-top-relink`` the retry waited about 3,780 cycles in WAIT and then spent at most 3 cycles in
  ACQ_BLIND, and in the acquisition-timeout case the last retry reached ACQ_DD in the PHY control's silent
  restart gap. All these relinks met the 150,000-symbol budget, on 12 more seeds of each case than
  ``make test`` runs and on three other cable profiles. A slave's first training after reset with the far
  end starting long after the training start was not run. Presetting the MSE again when WAIT ends would keep
  the decay in ACQ_BLIND. That change to the sequencer was not made.

Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target.

Failing tests
-------------

- ``test:steady_short-master-len01_con2`` RTL slicer SNR 33.9 dB is 0.60 dB below the model's 34.5 dB on the
  same samples (target within 0.5 dB). Zero symbol errors.
- ``test:steady_short-master-len03_con3`` RTL 30.6 dB, model 33.0 dB, 2.4 dB apart. Zero symbol errors.
- ``test:steady_short-master-len05_con2`` RTL 32.4 dB, model 33.4 dB, 1.0 dB apart. Zero symbol errors.
- ``test:steady_short-master-len07_con4`` RTL 31.3 dB, model 32.6 dB, 1.3 dB apart. Zero symbol errors.
- ``test:steady_short-master-len10_con3`` RTL 28.2 dB, model 31.5 dB, 3.3 dB apart. Zero symbol errors.
- ``test:steady_short-master-len12_con2`` ``link_ok`` rose 91,919 symbols after window 1 started, in window 3
  with the far end silent, and the PCS monitor found no alignment with the far-end symbols.
- ``test:steady_short-slave-len01_con2`` The first two window 4s ended without ``link_ok`` and the PHY control
  restarted the schedule. In the third, ``link_ok`` rose about 1,900 symbols into window 4 and fell again within
  2,000 symbols, so no steady state was recorded.
- ``test:steady_short-slave-len12_con2`` The first two window 4s ended without ``link_ok`` and the PHY control
  restarted the schedule. In the third, ``link_ok`` rose about 1,900 symbols into window 4 and fell again within
  2,000 symbols, so no steady state was recorded.
- ``test:erle-master-len01_con2`` ERLE 23.5 dB and echo taps at -19.6 dB against the applied echo with
  ``EC_TAIL`` programmed for the 4 kHz corner. The tail section at this slow pole pulls the taps away during
  training. With ``EC_TAIL`` at its reset value the slave run reaches 38.1 dB and -41.3 dB.
- ``test:erle-slave-len01_con2`` ERLE 38.2 dB against 40 dB with the normalized step of g and its training
  offset 3 (38.4 dB with offset 1, 29.3 dB before the normalized step), 80 taps -37.6 dB, taps and tail
  -19.7 dB against the applied echo in the model (-31.4 dB with offset 1).
- ``test:erle-master-len12_con2`` ERLE 6.5 dB, taps -28.5 dB with ``EC_TAIL`` for the 8 kHz corner. With
  ``EC_TAIL`` at its reset value the slave run reaches 47.0 dB and -60.6 dB.
- ``test:erle-slave-len12_con2`` ERLE 47.2 dB (4.3 dB before the normalized step of g) and 80 taps at
  -58.7 dB pass, but the model puts taps and tail at -29.4 dB against the applied echo (target -35 dB).
- ``test:erle-slave-len07_con4`` The model puts taps and tail together at -34.6 dB against the applied echo,
  0.4 dB short of -35 dB. The 80 taps alone are at -45.2 dB and the ERLE is 41.2 dB.
- ``test:erle-master-len01_con2-corner_m20`` ERLE 25.2 dB, 80 taps -21.0 dB, taps and tail -0.8 dB in the
  model (``make accept``).
- ``test:erle-master-len01_con2-corner_p20`` ERLE 38.5 dB, 80 taps -37.7 dB, taps and tail -29.3 dB in the
  model (``make accept``).
- ``test:erle-master-len05_con2-corner_m20`` ERLE 44.0 dB, 80 taps -49.7 dB, taps and tail -34.8 dB in the
  model (``make accept``).
- ``test:erle-master-len05_con2-corner_p20`` ERLE 36.7 dB, 80 taps -35.7 dB, taps and tail -18.7 dB in the
  model (``make accept``).
- ``test:erle-master-len12_con2-corner_m20`` ERLE 12.9 dB, 80 taps -34.2 dB, taps and tail -18.6 dB in the
  model (``make accept``).
- ``test:erle-master-len12_con2-corner_p20`` ERLE 43.0 dB, 80 taps -41.1 dB, taps and tail -21.1 dB in the
  model (``make accept``).
- ``test:erle-slave-len01_con2-corner_m20`` ERLE 22.0 dB, 80 taps -18.2 dB, taps and tail 2.6 dB in the model
  (``make accept``).
- ``test:erle-slave-len01_con2-corner_p20`` ERLE 34.9 dB, 80 taps -30.8 dB, taps and tail -10.8 dB in the
  model (``make accept``).
- ``test:erle-slave-len03_con3-corner_p20`` ERLE 40.6 dB, 80 taps -43.2 dB, taps and tail -34.99 dB in the
  model (``make accept``).
- ``test:erle-slave-len05_con2-corner_m20`` ERLE 41.4 dB, 80 taps -46.6 dB, taps and tail -31.6 dB in the
  model (``make accept``).
- ``test:erle-slave-len05_con2-corner_p20`` ERLE 33.0 dB, 80 taps -31.1 dB, taps and tail -13.8 dB in the
  model (``make accept``).
- ``test:erle-slave-len12_con2-corner_m20`` ERLE 11.9 dB, 80 taps -29.5 dB, taps and tail -12.1 dB in the
  model (``make accept``).
- ``test:erle-slave-len12_con2-corner_p20`` ERLE 37.3 dB, 80 taps -34.3 dB, taps and tail -14.2 dB in the
  model (``make accept``).

The ``erle`` misses come from the slow coupling corners (4, 8 and 20 kHz on ``len01_con2``, ``len12_con2`` and
``len05_con2``). There the taps and the tail gain settle away from the applied echo, while the SciPy Wiener
solution of the same records stays below -49 dB. The tail gain's step at slow poles was the cause of the
largest misses. With the step normalized to the present u and G's extra fraction bits, the slave runs at 4 and
8 kHz reach 38.4 and 45.2 dB, while the other ``erle`` cases listed here have not been rerun since. Every other profile meets both targets at all three corners, apart from the model's taps and tail on
``slave-len07_con4`` and ``slave-len03_con3-corner_p20``, which fall within 0.4 dB of -35 dB.

The three ``steady_short`` failures are all in the automatic start-up at the 8 kHz corner and, for the
slave, at the 4 kHz corner. The other 13 cases meet every use case 1 target, the model comparison included
(within 0.3 dB). Every figure here was measured with the echo canceller's tail section.
- ``test:echo_taps-len10_con3`` ERLE is 35.4 dB against the 40 dB target on the profile with the largest
  coupling tail (150 kHz corner, echo beyond tap 80 at -29.4 dB). The 80 taps are within -53 dB of the applied
  response, so the canceller is right and the first-order baseline-wander loop removes too little of the tail.
  Two settings were tried in the model: the default wander gears give 36.1 dB and a wander shift of 3
  throughout gives the best figure, 38.1 dB. Reaching 40 dB needs a tail canceller or another wander-loop
  structure, which is an architecture change.
- ``test:echo_taps-len15_con4`` ERLE is 38.9 dB against 40 dB (300 kHz corner), same cause.
- ``test:force`` Checked against the force rule of the interface specification (a clamped force counts as a
  saturation of its loop). The register bank's bound checker stops the run at the first ``BW_TRAIN`` write
  because it expects no force from that address, although the register map makes ``BW_TRAIN`` a forced
  register. On the RTL without the echo tail section the echo canceller and the DFE also clamp the word
  without counting it and the tail gain at window index 127 answers with ``pslverr``. With the echo tail
  section and the force rule in the RTL every check before ``BW_TRAIN`` passes.
- ``test:role_change-p200`` After the slave loses the link and restarts as master, the cold start is as
  specified (``ROLE_MASTER`` 1, ``FREQ`` 0 and no code move in window 1, echo taps 15 dB down) and the link
  returns 101,900 symbols after the schedule restart, but ``TRAIN_FAIL.SEARCH`` is set in the first cycles
  of window 2. The state log shows a failed search and a retrain about 30 symbols into window 2, where no
  failure condition of the sequencer document holds. Without the echo tail section the run also fails on
  ``EC_TAIL``.
- ``test:role_change-m200`` Same as ``role_change-p200`` (taps 23 dB down).
- ``test:holdover-p1`` The ERLE of the echo taps and the tail section against the applied echo is 35.5 dB
  against 40 dB with the echo tail section (33.7 dB without it, where ``EC_TAIL`` answers with ``pslverr``).
  In full duplex the baseline-wander correction cannot be told apart from the far-end signal, so this
  figure leaves it out, unlike the ERLE of the echo tests. Slicer SNR 31.2 dB, zero errors and zero code
  changes meet their targets.
- ``test:holdover-m1`` Same as ``holdover-p1`` (33.8 dB without the echo tail section).
- ``test:drift-wander`` The sampling phase lags the 4-code wander by up to 4.09 codes in a 5,000-symbol
  block against 3 codes (the dead band's 2.5 codes and half a code), and the ERLE is 32.7 dB without the
  echo tail section. No link loss, zero errors, slicer SNR 30.6 dB.
- ``test:drift-crossing`` The master locks at code 121 and the round trip drifts at 2 ppm. The forward slip
  comes after about 17 codes of drift and the backward slip after about 22 codes back, as the wrap hysteresis
  asks, but the echo canceller's tracking gears do not follow code moves of that size: the ERLE 2,000 to
  10,000 symbols after the slips is 10.4 and 13.9 dB against 40 dB. The link holds (slicer SNR 24.8 dB, one
  symbol error). The run was made on the RTL without the echo tail section, which also fails it on
  ``EC_TAIL``.
- ``test:drift-revolutions`` At one code per 1,000 symbols the echo canceller's tracking gears cannot follow
  the master's code, which moves the echo by about -37 dB of its power per code. After the first two
  backward slips the ERLE is 28.9 and 25.6 dB against 40 dB, the link is lost three times on the way to the
  first forward slip and the run ends with 44,830 symbol errors (slicer SNR 12.8 dB). The run is in
  ``test-top-drift-long`` and was made on the RTL without the echo tail section.

Missed targets
--------------

- Area. ``make synth`` gives 133k cells and 12.6k flops against the plan's 60k to 90k. The echo canceller is
  66.6k cells and 7.3k flops with its tail section, 832 per tap against at most 740. Its coefficient bank
  came down from 486 to 428 cells per tap by building the operand, the slip shift, the clamp, restart and
  force as one AND-OR per bit with reset through the selects. The rest of the bank is the 25-bit update
  adder, the 24 flops of each tap and the snapshot shadow with its enable multiplexers, which have no cheaper
  form in this library without enable flops. The chain is about 266 cells per stage. The FFE is 31.8k cells
  against about 13k.
- Layout. The reduced top (16 echo taps, 8 FFE taps) is about 76k cells, above the 40k at which the
  requirements ask for reduced sizes or unit-by-unit layout, so ``make pnr`` was run only through floorplan.
  No layout was routed, so the routed-netlist test and the Icarus start from X have not been run either.
- Hold before clock-tree synthesis. ``make synth`` reports -0.158 ns of hold slack (TNS -718 ns) at the fast
  corner on flop-to-flop paths with ideal clocks and 0.3 ns of uncertainty. Hold repair belongs to the
  layout, which has not been run. Setup slack at the slow corner is 0.816 ns.

Features and tests not built yet
--------------------------------

- ``make accept`` has not been run in full. Of its use case 1 cases only ``steady-slave-len07_con4`` and
  ``steady-master-len15_con4`` have been run at 1e6 symbols, and both met every target. Its ERLE runs have
  all been run. The 1e6-symbol runs of ``ppm`` and ``loss_none-long``
  were not rerun after they moved there.
- Master start-up with the partner's holdover error at its limit (DR-7) and a role change after a loss (DR-9)
  have no test yet.
- Mutants of the front end and the FFE are not in ``make mutants`` yet. Their adaptive paths (AGC in
  decision-directed mode, FFE adaptation) have no test against a model, so those mutants would survive.
- The retrain time after a 1 ms open cable depends on where the PHY control's schedule is when the cable
  closes (about 200k symbols in ``test-top-disturb``). The specification does not state a limit for it.
- Use case 1 as specified (eight profiles in both roles, 1e6 symbols each, adaptive loops, slicer SNR within
  0.5 dB of the model) has no test yet. The NumPy model covers the fixed chain, the echo canceller and the
  baseline-wander loop and predicts the timing lock point, but it has no FFE, DFE or AGC adaptation. Today the
  0.5 dB comparison runs on the fixed-coefficient chain (``test-top-fixed``) and the steady state after a cold
  start is checked against 21 dB only (``test-top-cold``).
- The symbol error rate over 1e6 symbols is measured in ``test-top-ppm`` only. ``test-top-disturb-long`` (1e6
  steady symbols after a cold start in each role) and ``test-top-drift-long`` (0.05 ppm of round-trip drift
  for 1e6 symbols) exist outside ``make test`` and have not been run.
- Mutants of the front end and the FFE are not in ``make mutants`` yet. Their adaptive paths (AGC in
  decision-directed mode, FFE adaptation) have no test against a model, so those mutants would survive.
- After each master forward slip, the echo canceller's tracking update uses a regressor one cycle off for the
  next p decisions, because its alignment counts clocks while the FFE counts valid samples. The effect is p
  slightly wrong updates per slip at a tracking step of 2^-12 or smaller.
- The time from the end of a disturbance to ``link_ok`` depends on where the PHY control's schedule is when
  the disturbance ends. After the 1 ms open cable in both roles, and after the 20 dB burst in the slave, the
  schedule that was running does not bring the link up, so window 4 times out and the schedule starts again
  (about 233k symbols from the disturbance to ``link_ok`` in ``test-top-disturb``). In the slave the burst
  still covers the start of window 1, acquisition locks about 29 codes from the usual phase, and the link
  does not qualify in that schedule. From that restart ``link_ok`` takes about 102k
  symbols, inside the 150,000 that the interface specification states.

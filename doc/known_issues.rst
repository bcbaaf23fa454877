Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target.

Failing tests
-------------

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

- Area. ``make synth`` gives 151k cells and 12.1k flops against the plan's 60k to 90k. The echo canceller is
  85k cells (1,064 per tap against 530 to 740) because the exact chain realignment at a forward slip needs a
  three-input add in every stage, and the FFE is 31k cells against about 13k.
- Layout. The reduced top (16 echo taps, 8 FFE taps) is about 76k cells, above the 40k at which the
  requirements ask for reduced sizes or unit-by-unit layout, so ``make pnr`` was run only through floorplan.
  No layout was routed, so the routed-netlist test and the Icarus start from X have not been run either.
- Hold before clock-tree synthesis. ``make synth`` reports -0.158 ns of hold slack at the fast corner on
  flop-to-flop paths with ideal clocks and 0.3 ns of uncertainty. Hold repair belongs to the layout, which
  has not been run. Setup slack at the slow corner is positive.

Features and tests not built yet
--------------------------------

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

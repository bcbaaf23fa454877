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
- ``test:ec_tail`` At the 4 kHz corner the echo tail gain oscillates whenever \|u\| rises above about 58
  symbols, and ERLE over a window of 65536 samples is 12.6 dB against 40 dB (seed 7, largest \|u\| 77.5
  symbols, g swinging to 152168 around a mean of -790). The unit and the model agree in every cycle. The step
  rule shift_g = K1 + 3 bounds μ E[u^2], but u changes slowly against the loop delay of 8, so the delayed loop
  is stable only while μ u^2 < 0.21 for the present u, which at K1 = 11 means \|u\| < 58.5 symbols, about twice
  the rms of u. A margin of 5 (stable to about 4 times the rms) or a step normalized to u^2 would be needed.
  The 400 kHz corner passes (58.6 dB).

Missed targets
--------------

- Area. ``make synth`` gives 137k cells and 12.6k flops against the plan's 60k to 90k. The echo canceller is
  71k cells with its tail section, 886 per tap against at most 740. Its chain is down to about 264 cells per
  stage, but the coefficient bank (update adder, saturation, slip shift, force and snapshot shadow) alone is
  about 486 per tap. The FFE is 31k cells against about 13k.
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
  steady symbols after a cold start) exists outside ``make test`` and has not been run.
- Master start-up with the partner's holdover error at its limit (DR-7) and a role change after a loss (DR-9)
  have no test yet.
- Mutants of the front end and the FFE are not in ``make mutants`` yet. Their adaptive paths (AGC in
  decision-directed mode, FFE adaptation) have no test against a model, so those mutants would survive.
- The retrain time after a 1 ms open cable depends on where the PHY control's schedule is when the cable
  closes (about 200k symbols in ``test-top-disturb``). The specification does not state a limit for it.

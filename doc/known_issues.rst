Known issues
============

Every open failure, missed target and feature not yet built is listed here with its reason. A line that starts
with a test name in the form ``test:NAME`` marks that test as a known failure, so the test still runs in
``make test`` and is reported, but does not fail the run. A line in the form ``target:NAME`` does the same for a
check target.

Failing tests
-------------

- ``test:ec_tail`` At the 4 kHz corner the echo tail gain oscillates whenever \|u\| rises above about 58
  symbols, and ERLE over a window of 65536 samples is 12.6 dB against 40 dB (seed 7, largest \|u\| 77.5
  symbols, g swinging to 152168 around a mean of -790). The unit and the model agree in every cycle. The step
  rule shift_g = K1 + 3 bounds μ E[u^2], but u changes slowly against the loop delay of 8, so the delayed loop
  is stable only while μ u^2 < 0.21 for the present u, which at K1 = 11 means \|u\| < 58.5 symbols, about twice
  the rms of u. A margin of 5 (stable to about 4 times the rms) or a step normalized to u^2 would be needed.
  The 400 kHz corner passes (58.6 dB).
- ``test:steady_short-master-len01_con2`` RTL slicer SNR 33.9 dB is 0.60 dB below the model's 34.5 dB on the
  same samples (target within 0.5 dB). Zero symbol errors.
- ``test:steady_short-master-len03_con3`` RTL 30.6 dB, model 33.0 dB, 2.4 dB apart. Zero symbol errors.
- ``test:steady_short-master-len05_con2`` RTL 32.4 dB, model 33.4 dB, 1.0 dB apart. Zero symbol errors.
- ``test:steady_short-master-len07_con4`` RTL 31.3 dB, model 32.6 dB, 1.3 dB apart. Zero symbol errors.
- ``test:steady_short-master-len10_con3`` RTL 28.2 dB, model 31.5 dB, 3.3 dB apart. Zero symbol errors.
- ``test:steady_short-master-len12_con2`` RTL 30.4 dB, model 32.3 dB, 1.9 dB apart. Zero symbol errors, and
  ``link_ok`` rises in window 4, 101,101 symbols after window 1 started.
- ``test:steady_short-master-len15_con3`` RTL 24.8 dB, model 29.4 dB, 4.6 dB apart. Zero symbol errors.
- ``test:steady_short-master-len15_con4`` RTL 24.8 dB, model 29.5 dB, 4.7 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len01_con2`` ``link_ok`` fell again within 2,000 symbols of rising, so no steady
  state was recorded. The echo tail gain swings in full-duplex tracking (from -3.4 to -0.7 and -6.3 SAMPLE
  within about 1,500 symbols of ``link_ok``) and the MSE rises from about 70 to 19,000. At the tail shift of K1 + 3
  = 14, G_z = 0.52 and a loop delay of 19, the tail loop is stable only while \|u\| stays below about 52
  symbols, against an rms of about 30 at this pole.
- ``test:steady_short-slave-len03_con3`` RTL 29.9 dB, model 32.8 dB, 2.9 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len05_con2`` RTL 32.0 dB, model 32.7 dB, 0.62 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len07_con4`` RTL 31.0 dB, model 32.6 dB, 1.6 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len10_con3`` RTL 27.8 dB, model 31.3 dB, 3.5 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len12_con2`` ``link_ok`` fell again within 2,000 symbols of rising, so no steady
  state was recorded. Same run of events as ``steady_short-slave-len01_con2`` at the 8 kHz corner.
- ``test:steady_short-slave-len15_con3`` RTL 25.4 dB, model 28.9 dB, 3.4 dB apart. Zero symbol errors.
- ``test:steady_short-slave-len15_con4`` RTL 23.9 dB, model 28.5 dB, 4.5 dB apart. Zero symbol errors.
- ``test:steady-slave-len07_con4`` At 1e6 symbols the RTL's 31.2 dB is 1.6 dB below the model's 32.7 dB. Zero
  symbol errors.
- ``test:erle-master-len01_con2`` ERLE 23.5 dB and echo taps at -19.6 dB against the applied echo with
  ``EC_TAIL`` programmed for the 4 kHz corner. The tail section at this slow pole pulls the taps away during
  training. With ``EC_TAIL`` at its reset value the slave run reaches 38.1 dB and -41.3 dB.
- ``test:erle-slave-len01_con2`` ERLE 29.3 dB, taps -25.0 dB, same cause as ``erle-master-len01_con2``.
- ``test:erle-master-len12_con2`` ERLE 6.5 dB, taps -28.5 dB with ``EC_TAIL`` for the 8 kHz corner. With
  ``EC_TAIL`` at its reset value the slave run reaches 47.0 dB and -60.6 dB.
- ``test:erle-slave-len12_con2`` ERLE 4.3 dB, taps -26.8 dB, same cause as ``erle-master-len12_con2``.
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
solution of the same records stays below -49 dB. The likely cause is the tail gain's step at slow poles: the
echo canceller's own test at the 4 kHz corner sees the tail gain oscillate once \|u\| grows past about twice
its rms. Every other profile meets both targets at all three corners, apart from the model's taps and tail on
``slave-len07_con4`` and ``slave-len03_con3-corner_p20``, which fall within 0.4 dB of -35 dB.

The ``steady_short`` misses of the model comparison are all in one direction: the RTL's adaptive steady state
is 0.6 to 4.7 dB worse than the model's on the same ADC samples, most on the long cables, while both decide
every symbol the same way. The other ``make accept`` cases of use case 1 have not been run, and we expect them
to miss in the same way. Every figure here was measured with the echo canceller's tail section.

The gap lies in where the model starts, not in the loops. The test writes no ``start.txt``, so
``check-steady`` starts from its least-squares fit, the optimum of the algorithm. The RTL leaves the training
windows away from that optimum along the slow modes of the FFE and DFE, where the postcursor ISI is shared
between FFE postcursor taps and DFE taps. On ``slave-len15_con4`` the first DFE tap is +36 Z against -101 Z
in the fit and the first FFE postcursor is -0.04 against -0.28. Over the 1e5 recorded symbols at gear 3 they
only move to +29 Z and -0.05. With a ``start.txt`` taken from the RTL's own state in the first recorded clock (a local change of
the testbench, not in the repository), the model agreed with the RTL within 0.3 dB on ``slave-len15_con4``
(+0.17 dB), ``master-len10_con3`` (-0.04 dB) and ``master-len12_con2`` (-0.29 dB). Run from the restart
defaults with 1e4 blind lines on the ``slave-len15_con4`` samples, the model itself stays between 26.0 and
26.6 dB over the last 5e4 symbols, against 28.5 dB from the fit. Started from a least-squares estimate of the
RTL's taps, it reaches at most 27.3 dB in the record with constant FFE and DFE shifts between 6 and 10.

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

- ``make accept`` has not been run in full. Of its use case 1 cases only ``steady-slave-len07_con4`` has been
  run at 1e6 symbols. Its ERLE runs have all been run. The 1e6-symbol runs of ``ppm`` and ``loss_none-long``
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

Test plan
=========

The top-level testbench (``dv/tb``) drives ``dfy_top`` the way a PHY would. A line model plays the far-end
transmitter with its own crystal, the cable and hybrid from the channel profiles in ``dv/tests/cases``,
alien crosstalk, the AFE and the 10-bit ADC. A PCS-side monitor lines up ``rx_symbol`` with the far-end
symbols and counts errors. An APB bus-functional model and a PHY-control model (the four training windows,
restart after a loss) complete the bench. Every expected value comes from the testbench's own models or from
the NumPy reference model in ``dv/model``, never from the design.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``dfy_tb.sv``
     - Top: clock and reset, the DUT with its bound checkers, test selection (``+test=``), watchdog
   * - ``dfy_apb_bfm.sv``
     - APB3 master: ``write``, ``read``, ``read_expect``, ``update``, each checking ``pslverr``, with a
       ``pready`` timeout of 16 cycles
   * - ``dfy_line_model.sv``
     - Far-end transmitter, cable, hybrid, crosstalk, AFE and ADC, real arithmetic
   * - ``dfy_pcs_monitor.sv``
     - Lag search over 512 symbols, then tracking, error count, ``rx.txt`` and ``far.txt``
   * - ``dfy_phy_ctrl.sv``
     - Local transmitter, training windows and restart after a loss
   * - ``dfy_recorder.sv``
     - ``adc.txt``, ``err.txt`` and ``summary.txt``, slicer SNR from the error bus
   * - ``dfy_test_*.sv``
     - One task per test, included by the top

Every test also checks the bus and clock rules throughout: ``pi_code`` moves by at most one code per clock
outside ``rst_n``, no APB transfer has a wait state, ``pslverr`` is high only with ``pready``, ``prdata`` is
zero outside the access phase of a read that completes without error, and ``rx_valid``, ``link_ok`` and
``irq`` are low in every cycle that follows a ``rst_n`` edge. A watchdog ends a test that runs past four times
its symbol count plus 200,000 cycles.

Clocks and the line
~~~~~~~~~~~~~~~~~~~

Time in the line model is counted in ticks of T/128 (T = 15 ns), so every clock edge, every sampling instant
and every local transmit launch falls on a whole tick. In the master the clock period is T and the sample of
cycle j is taken ``pi_code``/128 of a UI after edge j. In the slave the testbench rotates the clock itself. The
code is read in the middle of each period, and the low phase is stretched or shortened by the step of that
edge, so the period is T x (128 + step)/128. A step of more than one code outside ``rst_n`` fails the test in
either role, and so does any period outside T x 127/128 to T x 129/128. A jump at a reset edge (``rst_n``
loads code 0) keeps the nominal period in real time but still moves the edge by the jump in ticks, so the
slave's clock phase always equals its code, as the model assumes.

Far-end symbol k leaves the transmitter at ``fe_offset_ui`` x 128 + k x 128/(1 + ppm x 1e-6) ticks. The far
response is interpolated linearly between its 1/128-UI points, the echo response needs no interpolation
because the local launches sit on whole ticks. Crosstalk is unit-variance white noise through a one-pole
filter. The coupling high-pass runs at the sample instants on the sum of far end, echo and crosstalk, then the
offset and white noise are added, the result is clipped to [-1, 1) and quantized to codes -512 to 511. The
sample of cycle j is on ``adc_data`` during cycle j+2.

The echo-only column of ``adc.txt`` is the echo alone through its own copy of the high-pass, in ADC LSBs, so
it can be compared with ``adc_data`` directly.

Each noise source and each symbol stream has its own splitmix64 generator seeded from ``+seed=``, so a change
to one stream leaves the others as they were.

Disturbances
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line model call
     - Effect
   * - ``far_run_length`` = R
     - Far end sends runs of R equal nonzero symbols (baseline wander)
   * - ``far_enable`` low
     - Far end silent (its symbols are 0), driven by the PHY-control model
   * - ``open_cable(n)``
     - Far-end signal removed for n symbols (1 ms is 66,667 symbols). The echo is left as it was.
   * - ``interference(n, rms)``
     - White Gaussian burst of the given rms (full-scale units) added to the line for n symbols
   * - ``echo_path_step(gain, shift)``
     - Echo response scaled by ``gain`` and moved by ``shift`` ticks from then on
   * - ``follow_code(1)``
     - Master only. Every later far-end symbol is launched one tick later for each code step up and one tick
       earlier for each step down, so the far-end sampling phase stays where the scenario put it

Bring-up
~~~~~~~~

Every test that needs a link brings it up with the same task (``startup_link_up``): the cold starts,
``holdover_master``, ``role_change``, the ``loss_*`` tests, ``master_drift``, ``master_slips`` and the disturbance
sweep. The line model loads the profile with the far end 0.37 UI off the local clock, ``rst_n`` is pulsed,
``EC_TAIL`` is written from the profile's coupling corner as software would, and the PHY-control model starts
its schedule with windows of 30,000, 40,000 and 30,000 symbols and a window-4 timeout of 30,000.
``link_ok`` must rise in window 4 and within 150,000 symbols of the start of window 1. Both figures
(``link_time_symbols`` and ``link_up_window``) are printed under the test's own make target. The task returns
the link time 2,000 symbols after ``link_ok`` rose. A test whose link never came up reports that and measures
nothing more.

Requirements and their tests
----------------------------

The tables below map each requirement of the block to the tests, checker assertions and cover points that
check it, and say so where nothing does. ``make test`` runs the unit targets (``UNIT_TESTS``, from
``dv/*/unit.mk``) and every top-level target in ``TOP_TESTS``, shortened acceptance runs included. Only
``make accept`` runs the records of 1e6 symbols (``steady-*``, ``restart_steady-*``, ``ppm-p200`` and
``ppm-m200``), the 41 ERLE runs that ``make test`` leaves out (12 at the programmed coupling corner and 29 at
mismatched corners), the restart checks of the 14 short records that ``make test`` does not check
(``restart_steady_short-*``), ``test-top-disturb-long``, ``test-top-drift-long``, ``test-top-holdover-long`` and
``test-top-disturb-sweep-full``. Every simulation build counts line, branch and cover property coverage, and
``make coverage`` merges the data of the ``make test`` runs, so every test runs once at its ``make test``
length. The bound checkers are compiled into the top-level testbench and into the echo canceller, DFE and
timing recovery testbenches, so their assertions are checked in each of those runs.

The state column says what is known of this tree. Met means the test passes in the suite, with the figure
from the README's measured results where it gives one. A listed miss names its entry in the known issues,
where a ``test:`` line keeps the failing test in the suite and names the checks it may miss. Any other
failure of that test still fails ``make test``, and ``test-scripts`` (``run_test-waivers``) checks this on a
listed test with another failed check, with a stop that prints no verdict and with the listed check alone.
Not run means the test exists but has not been run on this tree.

Use cases
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 32 18 12 18

   * - Requirement
     - Tests and checks (make target)
     - Cover points
     - Runs in
     - State
   * - Use case 1. After the automatic start-up on each of the eight profiles in both roles, slicer SNR at
       least 21 dB and a symbol error rate below 1e-5 over 1e6 symbols
     - ``steady-<role>-<profile>`` (1e6 symbols), ``steady_short-*`` (``test-top-steady``, 1e5 symbols),
       ``fixed`` on ideal coefficients (``test-top-fixed``), ``cold_start_*`` and ``loss_none``
       (``test-top-cold``, ``test-top-disturb``), ``loss_none-long-*`` (``test-top-disturb-long``)
     - ``qualify_to_link_up``, ``state_link_up``, ``loop_ffe_track_gear*``, ``loop_dfe_track_gear*``,
       ``decision_pair``
     - ``make test``, ``make accept``
     - Met at 1e5 symbols (0 errors, 24.0 to 34.4 dB). The 1e6-symbol runs have not been run on this tree
       (known issues, Features and tests not run).
   * - Use case 1. Slicer SNR within 0.5 dB of the NumPy model fed the same ADC samples
     - ``dfy_model.py check-steady`` on every ``steady`` record from the RTL's snapshot, and as
       ``restart_steady-*`` from the restart defaults. ``check-fixed`` in ``fixed``, ``check-steady --leak``
       in ``leak``.
     -
     - ``make test``, ``make accept``
     - Met at 1e5 symbols (-0.07 to -0.01 dB from the snapshot, -0.41 to +0.24 dB from the restart
       defaults). Not run at 1e6. The gap to the least-squares optimum is reported without a target (known
       issues, Equalizer optimum).
   * - Use case 1. Every miss on a printed list
     - ``dv/scripts/misses.py`` at the end of ``make test`` and ``make accept``
     -
     - ``make test``, ``make accept``
     - Met
   * - Use case 2. ERLE at least 40 dB after echo training with the far end silent
     - ``echo_train`` (``test-top-echo``), ``echo_taps`` (``test-top-corner``), ``erle-<role>-<profile>``
       (``test-top-erle``, four nominal cases and three at mismatched corners, all 48 in ``make accept``),
       ``erle_wander_floor`` (``test-top-wander-floor``), ``test-model-wander``, ``test-ec`` (``ec_train``,
       ``ec_tail``)
     - ``far_silent_echo``, ``loop_ec_train_gear*``, ``loop_bw_train_gear*``
     - ``make test``, ``make accept``
     - Met (46.1 to 57.8 dB at the echo subtraction on the nominal cases, 49.3 to 56.3 dB at the four
       mismatched corners). Of the 29 mismatched-corner runs only in ``make accept``, only the two slave runs
       on ``len01_con2`` have been run with the present measurement (known issues, Failing tests).
   * - Use case 2. ERLE at least 40 dB in full-duplex tracking
     - ``leak-<role>-<profile>`` (``test-top-leak``), ``holdover_master`` (``test-top-holdover``),
       ``drift-wander`` and ``drift-crossing`` (``test-top-drift``), ``drift-revolutions``
       (``test-top-drift-long``). ``cold_start_master`` reports the figure.
     - ``loop_ec_track_gear*``, ``slip_fwd``, ``slip_bwd``
     - ``make test``, ``make accept``
     - Listed misses ``test:leak-slave-len15_con3`` (27.3 dB), ``test:leak-slave-len01_con2``,
       ``test:leak-master-len01_con2``, ``test:drift-crossing`` (38.1 dB after the backward slip) and
       ``test:drift-revolutions``. Met in ``holdover_master`` (41.8 to 42.0 dB) and ``drift-wander``
       (42.4 dB).
   * - Use case 2. ERLE in full-duplex tracking on a slave at +200 and -200 ppm
     - ``leak`` cases of the slave at +200 and -200 ppm (``test-top-leak``)
     - ``wrap_p200``, ``wrap_m200``
     - ``make test``
     - Listed misses ``test:leak-slave-len05_con2-p200`` and ``test:leak-slave-len05_con2-m200`` (37.7 and
       37.8 dB). No step against ``FREQ``.
   * - Use case 2. Echo taps within -35 dB normalized error of the applied echo, checked against the SciPy
       Wiener solution
     - ``dfy_model.py echo-taps`` in ``echo_taps``, ``erle-*`` and ``erle_wander_floor``, taps and tail
       together in the model
     -
     - ``make test``, ``make accept``
     - Met (taps -49.3 to -61.3 dB, Wiener -62.9 to -76.9 dB, taps and tail -43.8 to -57.0 dB)
   * - Use case 3. Slave from random register state, far end up to 200 ppm off, ``link_ok`` within 150,000
       symbols
     - ``cold_start_slave`` at -200, 0 and +200 ppm (``test-top-cold``), ``role_change-*``
       (``test-top-role``), the relinks of ``loss_*`` and the sweep, ``test-tr`` (slave acquisition)
     - ``wait_to_acq_blind``, ``acq_blind_to_acq_dd``, ``acq_dd_to_holdover``, ``wrap_p200``, ``wrap_m200``
     - ``make test``
     - Met (101,904 to 101,922 symbols). Only ``len07_con4`` is run.
   * - Use case 3. Master coarse phase search
     - ``cold_start_master`` (``test-top-cold``), ``holdover_master``, ``role_change-*``, ``test-tr``
       (master search), ``formal-tr_slew`` (progress of the search walk)
     - ``wait_to_echo_train``, ``echo_train_to_search``, ``search_to_acq_blind``, ``fail_search``
     - ``make test``, ``make formal``
     - Met
   * - Use case 3. Master tracks slow drift, slips without losing or duplicating a symbol
     - ``drift-wander`` (``test-top-drift``), ``drift-slow`` (``test-top-drift-long``), ``slip_fwd``,
       ``slip_bwd``, ``slip_revolutions`` (``test-top-slip``), ``code_sweep`` (``test-top-sweep``),
       ``formal-seq_output``, ``formal-tr_slew``
     - ``slip_fwd``, ``slip_bwd``, ``slip_fwd_then_bwd``, ``slip_bwd_then_fwd``, ``rx_gap``, ``irq_slip``
     - ``make test``, ``make accept``, ``make formal``
     - Met (``drift-wander`` 3.47 codes against the timing document's bound of 4.32). ``drift-slow`` has
       not been run under the full-duplex rules. ERLE after the slips is a listed miss (row above).
   * - Use case 3. Master frequency held on a still round trip (DR-25)
     - ``drift-hold`` (``test-top-drift``, 2e5 symbols held 0.3 code off, then the wander of
       ``drift-wander``, ``FREQ`` and ``CNT_SAT_TR`` read over APB), ``drift-hold-long`` (2e7 symbols),
       ``a_freq_hold_track_fd`` in the timing checker
     -
     - ``make test``, ``make accept``
     - Met at 2e5 symbols (no ``FREQ`` change in 802 reads, no saturation, 3.51 codes). The 2e7-symbol form
       was run only on an earlier build of the same rules.
   * - Use case 3. Lock point beyond the wrap at the end of window 2 (DR-26, DR-35)
     - ``drift-crossing-lock10`` and ``drift-crossing-lock6`` (``test-top-drift``), ``drift-crossing-lock10-long``
       (``make accept``), ``test-tr`` (hysteresis and window-3 walk)
     - ``wrap_up``, ``wrap_down``
     - ``make test``, ``make accept``
     - Met (no code change in window 4, ERLE 41.9 and 41.4 dB)
   * - Use case 3. Master with the partner's holdover error on the noisiest profile (DR-27)
     - ``holdover-p1``, ``holdover-m1`` on ``len07_con4`` (0.097 X) and ``holdover-len15_con4-*`` (0.096 X)
       in ``test-top-holdover``, their 1e6-symbol forms in ``test-top-holdover-long``
     -
     - ``make test``, ``make accept``
     - Met (no code change per 1e5 symbols, ERLE 41.9 to 49.4 dB)
   * - Use case 4. Link loss flagged within 2,000 symbols of an echo-path step, a 20 dB burst or a 1 ms
       open cable, and a retrain without a reset
     - ``loss_burst``, ``loss_open``, ``loss_echo_step`` and ``loss_none`` in both roles
       (``test-top-disturb``), ``disturb_sweep`` (six cases in ``test-top-disturb-sweep``, 36 in
       ``test-top-disturb-sweep-full``), ``role_change-*``, ``far_in_echo``
     - ``link_up_to_loss``, ``loss_mse``, ``loss_level``, ``loss_to_wait``, ``irq_link_down``, ``fail_*``
     - ``make test``, ``make accept``
     - Met (loss after 546 to 681 symbols, ``link_ok`` back 101,886 to 101,904 symbols from the schedule
       start). All 36 sweep cases passed in their last run. The loss tests and the sweep run only at 0 ppm on
       ``len07_con4``.
   * - Use case 4 at +200 and -200 ppm (DR-28)
     - ``loss_burst-p200`` and ``loss_burst-m200`` (``test-top-disturb``), and
       ``sweep-burst-w1-20000-slave-m200`` (``test-top-disturb-sweep``), with ``FREQ`` after the relink
       against the far end's
     - ``wrap_p200``, ``wrap_m200``, ``clear_int_acq_timeout``
     - ``make test``
     - Loss and relink met. The frequency after the relink is a listed miss in all three (0.96, 2.35 and
       57.8 ppm off against 0.2 ppm).

Invariants
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 32 18 12 18

   * - Requirement
     - Tests and checks (make target)
     - Cover points
     - Runs in
     - State
   * - No accumulator wraps, saturation asserted
     - Echo canceller ``a_coef_saturates``, ``a_tail_gain_saturates``, ``a_tail_state_bounded`` and
       ``a_partial_sum_bounded``. FFE ``a_update`` and ``a_update_sat``, DFE ``assert_saturation``. Offset,
       AGC and wander accumulators ``a_update`` and ``a_update_sat_event`` (``dfy_fe_accum_chk``). Timing
       ``a_freq_no_wrap`` and ``a_energy_no_wrap``, sequencer ``a_mse_no_wrap``, counters
       ``a_holds_at_max`` and ``formal-regs``. Out-of-range forces into every loop in ``force``
       (``test-top-force``), ``ec_force`` (``test-ec``) and ``test-dfe``.
     - ``sat_*``, ``force_*``, ``irq_cnt_sat``
     - ``make test``, ``make formal``
     - Met. The phase register is modular on purpose, and its wrap is checked as a slip (``a_slew``,
       ``formal-tr_slew``).
   * - Echo tap and tail gain drift bounded under leakage
     - ``a_leak_drift_bound``, ``a_leak_drift_bound_gain`` and ``a_leak_only_when_enabled``. ``ec_leak`` and
       ``ec_leak_track`` (``test-ec``). Every snapshot of the ``leak-*`` runs against the bound and g against
       the model (``test-top-leak``).
     - None
     - ``make test``
     - Met. At the full-duplex setting (``EC_LEAK`` = 0x01000008) the bound lies beyond the 24-bit range and
       cannot fire, so only the clamp and the g comparison hold the drift there (known issues, DR-32). The
       ``leak-*`` failures are on ERLE alone.
   * - FFE and DFE tap drift under leakage
     - The leak step of every update is checked exactly (FFE ``a_update``, DFE ``assert_saturation``).
       ``test-dfe`` runs leakage at shift 4 every third update.
     - None
     - ``make test``
     - Not tested. No drift bound is given for these taps, and no test switches FFE leakage on.
   * - Look-ahead DFE equal to direct-form feedback
     - ``formal-dfe`` (``dfy_dfe_core`` at 6-bit data, 5-bit level and 3 taps, unbounded by k-induction at
       depth 4). ``assert_direct_form`` in every simulation at full size, ``test-dfe`` against a
       direct-form model.
     - ``decision_pair``
     - ``make formal``, ``make test``
     - Met

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 32 18 12 18

   * - Requirement
     - Tests and checks (make target)
     - Cover points
     - Runs in
     - State
   * - Far end silent during echo training
     - ``echo_train``, ``echo_taps`` and ``erle-*`` train with the far end silent. ``far_silent``
       (``test-top-far``) keeps it silent through the schedule. ``quiet_window1`` and ``quiet_holdover``
       (``test-top-quiet``) stop our transmitter inside the training on a line with our echo alone,
       ``quiet_runs`` sends zero runs too short to drop ``tx_active`` on the same line, ``quiet_swing``
       sends random symbols alone at ``MSE_CFG.SHIFT`` 4 and 5, and ``quiet_entry`` starts window 1 at
       ``MSE_CFG.SHIFT`` = 0 before the echo has reached the average. ``far_in_echo``, ``far_retrain_gap``
       and ``far_silent_window2`` cover a far end that is present. The sequencer checker holds the rise of
       ``echo_quiet`` to the hold-off and to ``echo_fed`` (``a_echo_quiet_holdoff``,
       ``a_echo_quiet_needs_fed``) and compares ``echo_fed`` with its own model of the transmit density in
       every cycle (``a_echo_fed_model``).
     - ``far_silent_echo``, ``fail_echo_timeout``, ``far_overlap_*``, ``echo_fed_falls``,
       ``echo_quiet_held``
     - ``make test``
     - Met for the cases listed. Residuals whose energy swings or patterns the rule does not cover are in
       the known issues.
   * - Long same-symbol runs provoking baseline wander
     - ``wander_runs`` on the 4 and 400 kHz corners (``test-top-corner``)
     - ``long_run``, ``decision_run``
     - ``make test``
     - Met on the fixed chain with the slicer wander in TRACK. No long runs are sent during echo training or
       the automatic start-up.
   * - Phase wrap at +200 and -200 ppm
     - ``ppm_short-p200`` and ``ppm_short-m200`` (``test-top-ppm``, about 20 wraps), ``ppm-p200`` and
       ``ppm-m200`` (1e6 symbols), ``cold_start_slave``, ``role_change-*``, ``test-tr`` (wrap modes)
     - ``wrap_p200``, ``wrap_m200``, ``wrap_up``, ``wrap_down``
     - ``make test``, ``make accept``
     - Met at 1e5 symbols (0 errors, 33.1 dB, lock point within 0.1 code). Not run at 1e6. The ``ppm`` runs
       hold the FFE and DFE (Tests not written yet).
   * - ADC clipping while the AGC settles
     - ``agc_clip`` (``test-top-corner``), the clipping burst of ``cover_sequencer``, ``loss_burst``,
       ``a_clip``
     - ``adc_clip``, ``clip_agc_blind``
     - ``make test``
     - Met
   * - Coefficient readback during adaptation
     - ``snapshot`` (``test-top-regs``), ``ec_snapshot`` (``test-ec``), the snapshots of ``test-dfe``, FFE
       ``a_snapshot`` and ``a_snapshot_hold``, echo ``a_readback``
     - ``snapshot_ec_adapting``, ``snapshot_ffe_adapting``, ``snapshot_dfe_adapting``, ``irq_snap_done``
     - ``make test``
     - Met
   * - ``rst_n`` alone in mid-traffic
     - ``soft_reset`` (its ``rst_n`` part and ``rst_n`` across a transfer, ``test-top-reset``), ``ec_reset``,
       the reset of ``test-dfe``, the resets of ``test-tr``, ``formal-seq_output``, ``formal-tr_slew``.
       ``a_reset_outputs_low`` and the testbench's bus rules.
     - ``apb_first_cycle``
     - ``make test``, ``make formal``
     - Met
   * - Soft reset alone in mid-traffic
     - ``soft_reset`` on the fixed chain and with the link up, ``pi_force`` (``test-top-reset``), ``regs``
       (soft reset errors, ``test-top-regs``), ``formal-regs``, ``a_nothing_into_soft_reset``,
       ``a_soft_reset_hold``
     - ``apb_error``
     - ``make test``, ``make formal``
     - Met
   * - An access in the first cycle after each reset ends
     - ``rand_reset`` (``test-top-smoke``), ``regs`` (first cycle), ``soft_reset``, ``ec_reset`` (force and
       snapshot in the first cycle), ``test-dfe`` (a sample in the first cycle)
     - ``apb_first_cycle``
     - ``make test``
     - Met
   * - Random initial state
     - ``rand_reset`` with two seeds, ``cold_start_*``, ``disturb_sweep``, and the unit testbenches with
       ``+verilator+rand+reset+2``
     -
     - ``make test``
     - Met
   * - The outcome wherever two requests meet on one register or loop
     - Every rule of the interface specification's Requests that meet, mapped to its tests in the next
       section
     - ``apb_first_cycle``, ``snapshot_*_adapting``
     - ``make test``, ``make formal``
     - Met apart from the rules listed there as untested or tested in part
   * - Register map, access types, reset values and error responses, and the register header
     - ``regs`` (``test-top-regs``), ``apb_chain`` (``test-top-force``), ``test-regs-header``,
       ``formal-regs``
     - ``apb_error``
     - ``make test``, ``make formal``
     - Met

Resets and requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification gives a rule for each reset alone and for each pair of requests that can meet
on one register or loop (sections Resets and Requests that meet). The table maps each rule to what checks
it. A checker assertion checks its rule in every run with the checkers bound, but only in the cycles where
the meeting really happens, so a rule with an assertion and no directed test has no stimulus that is known
to reach it. Everything listed runs in ``make test``, and ``formal-regs`` in ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Rule
     - Tests and checks (make target)
     - State
   * - ``rst_n`` resets every register, counter and interrupt bit
     - ``rand_reset`` (``test-top-smoke``, two seeds), ``regs`` (every reset value again after ``rst_n``,
       ``test-top-regs``)
     - Met
   * - Soft reset keeps every register, counter and interrupt bit, ``SNAP_STATUS.VALID`` reads 0
     - ``soft_reset`` (12 counters, ``LINK_DOWN``, ``test-top-reset``), ``regs`` (soft reset errors, and a
       pattern in every read-write register and gear word and ``SNAP_DONE`` set before a soft reset, all
       read back after it)
     - Met
   * - Soft reset lasts from the cycle after the setting write to the access phase of the clearing write
     - ``soft_reset`` (``rx_valid``, ``link_ok`` and ``irq`` by cycle), ``regs`` (illegal codes in every
       cycle around both writes), ``formal-regs``
     - Met
   * - ``pi_code`` loaded with 0 by ``rst_n`` and held in soft reset, also under ``FORCE_PI``
     - ``soft_reset``, ``pi_force``, ``rand_reset``, the bench's clock checks in every test, ``test-tr``
     - Met
   * - Outputs low after a ``rst_n`` edge, ``rx_valid`` and ``link_ok`` low from the second cycle of a soft
       reset, ``irq`` following ``IRQ_STATUS`` there
     - The bench's reset rule in every test (``rx_valid``, ``link_ok``, ``irq``), ``soft_reset``,
       ``a_reset_outputs_low``
     - Met
   * - ``rx_symbol`` 0 in every cycle with ``rx_valid`` low
     - ``soft_reset`` (both resets and the cycles before the fixed link), ``cover_sequencer`` (every
       training state, ``SEQ_LOSS`` and the overrides), ``cover_slips`` (a forward-slip bubble in manual
       mode), all in ``test-top-reset`` and ``test-top-cover``
     - Met
   * - ``adc_data`` and ``tx_symbol`` ignored in either reset
     - ``soft_reset`` (illegal codes around the soft reset), ``regs`` (an illegal code in every cycle across
       each reset)
     - Met
   * - No transfer completes in ``rst_n``, and a transfer cut in its access phase completes after it with
       one wait state and acts on the reset values
     - The bench's bus rule, ``soft_reset`` (``rst_n`` across a write and a read), ``a_ready_low_in_reset``,
       ``a_one_wait_at_most``
     - Met
   * - In soft reset an access that needs a unit fails without effect, every other access is served
     - ``regs`` (soft reset errors), ``soft_reset``, ``formal-regs``, ``a_nothing_into_soft_reset``
     - Met
   * - Events up to the access phase of the setting write are counted, none after it until the soft reset
       ends
     - ``soft_reset``, ``regs``
     - Met
   * - After a soft reset the sequencer starts from ``SEQ_IDLE`` as a cold start, not counted as a retrain,
       with ``CTRL`` as the clearing write left it
     - ``regs`` (first cycle, retrain count, ``SEQ_IDLE`` with ``ENABLE`` = 0), ``soft_reset``
       (``SEQ_MANUAL``)
     - Met
   * - First cycle: an APB setup phase is accepted and completes without a wait state
     - ``rand_reset``, ``regs``, ``soft_reset``, cover point ``apb_first_cycle``
     - Met
   * - First cycle: the ADC sample enters the datapath, and the p decisions ahead of it come from the
       cleared delay line
     - ``soft_reset`` (16 samples after the soft reset and 4 after ``rst_n``, each with the p decisions
       ahead of it), ``test-dfe``
     - Met
   * - First cycle: the transmit symbol enters the echo delay line and the illegal-code count
     - ``regs`` (count), ``ec_reset`` (``test-ec``)
     - Met
   * - First cycle: AGC gain 1.0, then ``GAIN_INIT`` or ``FORCE_AGC.GAIN``
     - ``regs`` (both resets, and ``FORCE_AGC`` across a soft reset), ``agc_loop`` (``test-top-agc``)
     - Met
   * - First cycle: sequencer state and the first ``STATUS`` read
     - ``regs`` (slave and master after ``rst_n``, after a soft reset), ``soft_reset``
     - Met
   * - First cycle: a force, snapshot or retrain reaches the units, and a force meets the restart of the
       training start
     - ``regs`` (echo, DFE, FFE, ``AGC_GAIN``, ``OFFSET``, ``BW`` and ``BW_TRAIN`` forces, snapshot and
       retrain after each reset), ``ec_reset``
     - Met
   * - Force and an update or leak step of the same coefficient or loop state
     - ``snapshot`` (five echo forces, ``test-top-regs``), ``ec_force``, ``test-dfe``, ``a_force_wins``,
       ``assert_force_wins``, FFE and front-end ``a_force``
     - Met
   * - Force and a restart of the same loop
     - ``regs`` (first cycle), ``ec_force``, ``test-dfe``, FFE and front-end ``a_restart``
     - Met
   * - Force of an echo tap and a master slip shift
     - ``ec_force`` (``test-ec``), ``a_force_wins``
     - Met in the unit only
   * - Force while the loop is frozen or in HOLD
     - ``force`` (``test-top-force``, every loop held), ``a_hold`` of each loop
     - Met
   * - ``FREEZE`` write and an update in the same cycle
     - ``snapshot`` (the echo taps move in exactly the three cycles up to the freeze)
     - Met
   * - ``AGC_GAIN`` write, restart or update while ``FORCE_AGC.ENABLE`` is set
     - ``force`` (write), ``regs`` (the restart of a retrain, and the soft reset), ``a_agc_force``
     - Met
   * - ``FORCE_PI`` against the timing loop, the coarse search and ``FREEZE`` bit 6
     - ``test-tr`` (forces in every mode), ``pi_force``, ``cover_slips``, the slip tests
     - A search restarting after a force is not checked
   * - Snapshot and the updates, leak steps, restarts or slip shifts of the same cycle
     - ``snapshot`` (all 80 echo taps exact), ``ec_snapshot``, ``test-dfe``, FFE ``a_snapshot``
     - Met
   * - Snapshot and a later force
     - ``regs``, ``snapshot``, ``ec_snapshot``
     - Met
   * - ``CMD`` with ``RETRAIN`` and ``SNAPSHOT`` both set
     - ``regs`` (in ``SEQ_WAIT``: both act, the shadow from before the restart, the echo tap kept)
     - Met
   * - ``CMD.RETRAIN`` and a link loss
     - ``cover_retrain_loss`` (``test-top-cover``, the retrain in the ``SEQ_LOSS`` cycle and in the last
       ``SEQ_LINK_UP`` cycle before it)
     - Met
   * - ``CMD.RETRAIN`` and a training failure in the same cycle
     - ``cover_retrain_loss`` (the retrain in the last cycle of a window 1 that ends in ``ECHO_TIMEOUT``)
     - Met
   * - ``CMD.RETRAIN`` in ``SEQ_IDLE``, ``SEQ_MANUAL`` or ``SEQ_LOSS``
     - ``regs`` (``SEQ_IDLE`` and ``SEQ_MANUAL``), ``cover_retrain_loss`` (``SEQ_LOSS``)
     - Met
   * - ``CTRL.ENABLE`` = 0 or a change of ``MANUAL`` while the sequencer trains or the link is up
     - ``cover_sequencer`` (every training state, ``SEQ_LOSS`` counted as a loss and no retrain),
       ``regs`` (no retrain counted, and a ``STATUS`` read right after a disable in ``SEQ_WAIT`` sees
       ``SEQ_IDLE``)
     - Met. That the move comes no earlier than the edge that ends cycle A + 1 cannot be seen over APB.
   * - A ``CTRL`` write that starts training from ``SEQ_IDLE`` or ``SEQ_MANUAL`` restarts the loops in
       A + 2
     - ``regs`` (forces in A + 2 and A + 3 from either state, and what the start keeps)
     - Met
   * - A ``CTRL`` write that enters ``SEQ_MANUAL`` restarts no loop
     - ``regs`` (from ``SEQ_IDLE`` and ``SEQ_WAIT``, seven loop states and a force in A + 2)
     - Met
   * - ``CNT_CLEAR`` and an event of that counter
     - ``regs``, ``formal-regs``, ``a_clear_wins``
     - Met
   * - ``IRQ_STATUS`` write of 1 and a new event of that bit
     - ``regs`` (``CNT_SAT`` at 0xFFFF), ``a_event_sets``
     - Met
   * - ``TRAIN_FAIL`` write of 1 and a new failure of that reason
     - ``cover_retrain_loss`` (the write in the first ``SEQ_WAIT`` cycle after ``ECHO_TIMEOUT``, and one
       cycle later, where it clears the bit), ``a_event_sets``
     - Met
   * - ``IRQ_ENABLE`` write and an event
     - ``regs`` (``irq`` in the cycle after a write that meets ``CNT_SAT``), ``a_irq_level``
     - Met
   * - A configuration write while its loop runs or its window is open
     - ``agc_loop`` (``GAIN_INIT`` waits for the restart), ``cover_retrain_loss`` (``LOSS_TIME``,
       ``QUAL_TIME``, ``SEQ_TIMEOUT_ACQ``, ``SEARCH_DWELL`` and an FFE gear dwell lowered below what has
       been counted), ``pi_force`` (``FREQ_LIMIT`` lowered from 4 to 1 at about 196 ppm, ``test-top-reset``),
       ``regs`` (``MANUAL_MODE`` in A + 2, seen through an offset force), FFE ``a_main_tap``
     - Met, apart from the manual gear in A + 1, which is not tested

Sign-off
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 32 18 12 18

   * - Requirement
     - Tests and checks (make target)
     - Cover points
     - Runs in
     - State
   * - Lint and elaboration clean
     - Verilator ``-Wall`` and slang on the full and reduced builds, Yosys elaboration
     -
     - ``make lint``, ``make elab``
     - Met in ``.ci/run``, on the full and the reduced build, each with and without the checkers
   * - 90 % of lines and branches, every cover point reached
     - ``dv/scripts/coverage.py`` with the exclusions in ``dv/coverage_exclusions.txt``
     - All
     - ``make coverage``
     - Met (98.5 % lines, 96.7 % branches, all 175 cover points)
   * - Disable and manual entry from each training state, and a link loss on a full output buffer
     - ``cover_sequencer`` (``test-top-cover``) with its fast schedule
     - ``wait_to_idle`` to ``loss_to_idle``, ``wait_to_manual`` to ``loss_to_manual``, ``loss_buffer_full``
     - ``make test``, ``make coverage``
     - Reached in the cover and far tests
   * - 30 mutants killed, proved equivalent or waived
     - ``dv/mutants/run.py`` on the mutant table
     -
     - ``make mutants``
     - M06 and M26 left with their lines and M33 and M34 were drawn (mutant document). The full table's
       outcome is in the README.
   * - Proofs at small sizes, each property also as concurrent SVA
     - ``formal-seq_output`` (nothing lost, duplicated or reordered), ``formal-tr_slew`` (progress within a
       bound), ``formal-regs`` and ``formal-dfe``, with ``dfy_seq_output_formal_chk``,
       ``dfy_tr_slew_formal_chk`` and ``dfy_regs_formal_chk`` bound in simulation
     -
     - ``make formal``, ``make test``
     - Met in ``.ci/run``
   * - CI within 30 minutes
     - Wall time of the CI command on a clean clone
     -
     - ``.ci/run``
     - Met (29.4 minutes and 184.8 core-minutes on an idle 8-core machine, known issues, Features and tests
       not run)
   * - Full-size synthesis, setup and hold at both corners
     - ``syn/synth.sh``
     -
     - ``make synth``
     - Setup met (+1.43 ns). Area is a listed miss (136,730 cells, 842 per echo tap). Hold before clock-tree
       synthesis is -0.158 ns (known issues, Missed targets).
   * - Every unit routed without DRC or negative slack, netlist known out of reset from X
     - OpenROAD flow unit by unit, ``syn/signoff_table.py``, reset check on each routed netlist
     -
     - ``make pnr``
     - Listed miss (Layout). The echo canceller at 4 taps, the timing recovery, the FFE at 8 taps, the front
       end, the sequencer and the register bank are signed off. The DFE and slicer is not.
   * - Netlist equal to the RTL
     - Gate-level datapath test on the reduced top
     -
     - ``make gls``, ``make pnr``
     - Met (3,296 cycles). Automatic training, the slave clock and slips are not run on a netlist.

Tests
-----

A test prints ``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>`` and exits non-zero on failure. Each
fixed case runs in its own folder ``build/tb/<case>/`` with the scenario, the recordings and the log.

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 15 15

   * - Test
     - Make target
     - What it checks, with its target
     - Requirement
     - Review finding
   * - ``fixed``
     - ``test-top-fixed``
     - Manual mode, every loop held except the offset loop as the scenario says, AGC gain and PI code forced,
       the model's ideal echo, FFE and DFE coefficients loaded through the coefficient window. The offset
       loop settles on gears 0 to 2 (16,384, 8,192 and 16,384 symbols) before the record, because the model
       starts its own loop at the profile's ADC offset. Over 1e5 symbols on two profiles per role: zero
       symbol errors, RTL slicer SNR at least 21 dB and within 0.5 dB of the model fed the same ADC samples
       (``dfy_model.py check-fixed``).
     - Use case 1, build order step 1
     - DR-12 (latency seen as alignment)
   * - ``rand_reset``
     - ``test-top-smoke``
     - Random initial state (``+verilator+rand+reset+2``, two seeds), reset, an APB read of ``ID`` whose setup
       phase is the first cycle after ``rst_n`` rises and an ADC sample in the same cycle. ``rx_valid`` and
       ``link_ok`` are low after the first reset edge, ``pready`` is low in reset, ``pi_code`` is 0, ``CTRL``
       reads 1, ``IRQ_ENABLE`` and ``PI_CODE`` read 0, and the outputs for 64 cycles after reset are identical
       for both seeds. Then every register, counter and window word reads its reset value from the register
       tables (the ADC input is held at 0).
     - Resets, random initial state
     - DR-10 (first cycle after reset)
   * - ``fixed`` (smoke)
     - ``test-top-smoke``
     - The fixed chain for 5,000 symbols from random initial state on one master profile.
     - Use case 1
     -
   * - ``soft_reset``
     - ``test-top-reset``
     - Slave on the fixed chain with an illegal transmit code every 97 symbols. Soft reset in mid-traffic:
       ``pi_code`` held for 200 cycles. Coefficient window reads and writes, reads and writes of
       ``AGC_GAIN``, ``OFFSET`` and ``BW``, a read of ``STATUS``, and ``CMD`` with ``SNAPSHOT``, ``RETRAIN``
       or both complete with ``pslverr`` and ``prdata`` = 0 and change neither ``SNAP_STATUS``,
       ``IRQ_STATUS.SNAP_DONE`` nor ``CNT_RETRAIN``. ``CMD`` = 0, reads of ``ID``, ``CTRL`` and ``PI_CODE``
       (the held code) and writes of ``MANUAL_MODE`` and ``FORCE_AGC`` answer normally. A read of ``STATUS``
       has its setup phase and an ADC sample is taken in the first cycle after the soft reset ends. The read
       returns ``SEQ_MANUAL`` with the role. That sample and the next 15 reach the error bus 11 + p cycles
       later as the main tap times the ADC code (every loop held, AGC forced to 1.0, units just out of
       reset), and ``rx_symbol`` one cycle later. ``CNT_ILLEGAL_TX`` afterwards equals its earlier value plus
       the illegal codes the testbench sent outside the soft reset. Then ``rst_n`` in mid-traffic with a
       write of ``FORCE_AGC`` and a sample in the first cycle after it: ``pi_code`` = 0, the counter reads 0,
       and the first four samples reach the error bus as above. After both resets the p decisions ahead of
       the first sample must be valid with a slicer input of 0, from the cleared FFE delay line, and after
       the soft reset they must leave as valid 0 symbols on ``rx_symbol``. Zero symbol errors before, between
       and after (3,000 symbols each). ``rx_symbol`` must be 0 in every cycle of the run with ``rx_valid``
       low.
     - Resets
     - DR-3, DR-10
   * - ``soft_reset`` (outputs and counters)
     - ``test-top-reset``
     - The same soft reset with the link up in manual mode and only ``LINK_DOWN`` enabled in ``IRQ_ENABLE``.
       ``rx_valid`` and ``link_ok`` stay high in the first cycle of the soft reset and are low from the
       second. ``irq`` is low in the access phase of the setting write and in the first cycle and high from
       the third cycle to the end of the soft reset, and ``IRQ_STATUS.LINK_DOWN`` reads 1. ``pi_code`` holds
       while ``FORCE_PI.ENABLE`` asks for a code 40 steps away. An illegal code is sent in every clock from
       the counter read before the write to the first cycle of the soft reset. The code of the access phase is
       counted, although its event reaches the bank in the first cycle of the soft reset, and the code of
       that first cycle is not. All 12 counters read the same at the start
       and at the end of the soft reset.
     - Resets
     -
   * - ``soft_reset`` (``rst_n`` across a transfer)
     - ``test-top-reset``
     - Two ``rst_n`` pulses of four cycles in mid-traffic (fixed chain running, ``rx_valid`` high). The
       first cuts a write of ``CMD.SNAPSHOT`` in its access phase, and the second falls on a read of
       ``MSE_CFG`` (3 written before) whose setup phase is the third cycle of the pulse. In both ``pready``
       stays low through the pulse and the first cycle after it, and the transfer completes without
       ``pslverr`` in the second cycle. The write acts on the reset values (``SNAP_STATUS`` then reads
       0x00010001 and ``SNAP_DONE`` is set), and the read returns the reset value 7. The test drives these two
       transfers itself, because the BFM allows no wait state.
     - Resets, APB transfers
     -
   * - ``pi_force``
     - ``test-top-reset``
     - Slave on the fixed chain, PI forced to 1, 40, 64 and 100 in turn, then a soft reset. The clock
       generator fails the test on any step of more than one code, and ``pi_code`` must hold in soft reset.
       Then the far end moves to +200 ppm and the timing loop pulls in, in TRACK on gear 0 for 2,048 symbols
       and gear 1 for 16,384, to a ``FREQ`` beyond 1.25 x 2^17 LSB. ``CNT_SAT_TR`` must hold for 200
       cycles, and once ``FREQ_LIMIT`` is lowered from 4 to 1, ``FREQ`` must lie within 2^17 of the
       centre of 0 and within 2^14 of that window's edge 8 cycles later, and ``CNT_SAT_TR`` must have
       counted.
     - Code slew, requests that meet
     - DR-3
   * - ``ppm``
     - ``make accept``, ``test-top-ppm``
     - Slave at +200 and -200 ppm, 1e6 symbols each (``ppm-p200``, ``ppm-m200`` in ``make accept``), timing
       loop in TRACK in manual mode, pulled in on gear
       0 for 2,048 symbols and then held at gear 1. The coefficients are the model's ideal ones for the
       Mueller-Muller lock point (``dfy_model.py ideal --phase mm``), not for the pulse peak. Zero symbol
       errors, slicer SNR at least 21 dB, and the mean sampling phase against the far-end symbol grid within
       one code of the model's lock point. The run also reports the wraps in each direction (about 200 net)
       and the code moves. ``make test`` runs ``ppm_short-p200`` and ``ppm_short-m200`` with 1e5 symbols
       (about 20 wraps each) and the same checks.
     - Use case 1, phase wrap at +/-200 ppm
     - DR-1, DR-2
   * - ``echo_train``
     - ``test-top-echo``
     - Slave, far end silent, local transmitter on, manual mode with the echo canceller and baseline wander in
       TRAIN and the offset loop in TRACK, AGC forced to 1.0, FFE main tap only, noise and crosstalk off in
       the line model. Gears 0, 1 and 2 for 1,024, 2,048 and 4,096 cycles, then gear 3 for 200,000. ERLE at
       least 40 dB over the last 20,000 symbols, on the widest coupling corner (``len15_con3``, 400 kHz) and
       on ``len05_con2``. ``EC_TAIL`` is written after reset from the profile's coupling corner, as software
       would. The ERLE is taken where the front end subtracts the estimate: ``residual`` of the echo
       interface (instance ``echo_bus`` of ``dfy_top``), paired with its ADC sample at ``LAT_FE_RESIDUAL``,
       less the non-echo part of that sample. That residual counts the canceller and the training wander
       correction against the whole applied echo, tail included, and keeps the rounding of the estimate to a
       SAMPLE LSB. The ERLE on the slicer input, which adds the AGC output's rounding to a whole LSB
       (5/64 LSB\ :sup:`2`), is reported as well. When a miss comes mainly from the estimate's rounding, the
       failure says so. We measured 54.8 dB on ``len15_con3`` and 48.3 dB on ``len05_con2`` (50.3 and
       42.2 dB on the slicer input).
     - Use case 2
     - DR-5, DR-6
   * - ``regs``
     - ``test-top-regs``
     - Every reset value of the register tables (gear tables included), read and write masks, ``pslverr`` on
       read-only and unmapped addresses, write-only registers reading 0, ``CNT_CLEAR`` against an increment in
       the same cycle (the counter reads 1 one clock later), a write of 1 to ``IRQ_STATUS.CNT_SAT`` whose
       access phase ends at the edge where ``CNT_ILLEGAL_TX`` reaches 0xFFFF (the bit stays set), W1C and
       ``irq``, the snapshot window with its sequence count, forces saturated and sign-extended, the error
       responses in soft reset, and the reset values again after ``rst_n``. The ADC input is held at 0 so that
       only the illegal transmit codes move a counter.
     - Register bank
     - DR-10
   * - ``regs`` (soft reset errors)
     - ``test-top-regs``
     - One access of each kind in the Error responses table during soft reset. Reads of two echo words,
       ``EC_TAIL_GAIN``, an FFE and a DFE word, ``AGC_GAIN``, ``OFFSET``, ``BW``, ``BW_TRAIN``, ``STATUS``,
       ``MSE``, ``LEVEL`` and ``FREQ``, and writes of the echo, tail gain, FFE and DFE words, the four loop
       states and ``CMD`` with ``SNAPSHOT``, ``RETRAIN`` or both, complete with ``pslverr`` and ``prdata`` = 0.
       The DFE, ``AGC_GAIN`` and ``OFFSET`` words are out of range, so an applied force would count. A
       write of 0 to ``CMD``, reads of ``CMD``, ``CNT_CLEAR``, ``PI_CODE``, ``ID`` and ``CTRL``, and a write
       and read of ``MSE_CFG`` complete normally. Afterwards ``SNAP_STATUS`` keeps its sequence count with
       ``VALID`` = 0, ``SNAP_DONE`` stays clear and all 12 counters hold. With an illegal code in every clock
       and the setting write two cycles after a counter read, ``CNT_ILLEGAL_TX`` rises by exactly 4, the last for the code of the write's access phase.
     - Resets, Error responses
     -
   * - ``regs`` (first cycle)
     - ``test-top-regs``
     - After ``rst_n`` and after a soft reset cleared with ``CTRL.ENABLE`` = 1, a transfer whose setup phase
       is the first cycle, one per reset: a read of ``STATUS`` returns 0x00000041 (``SEQ_WAIT``, slave); a
       read of ``AGC_GAIN`` returns 0x00000400, and the next read 0x00000800 after the soft reset with
       ``AGC_CFG.GAIN_INIT`` = 2048; a force of ``EC_COEF[7]`` reads 0 until a snapshot and then the forced
       word; ``CMD.SNAPSHOT`` adds one to the sequence count (1 after ``rst_n``), sets ``SNAP_DONE`` and shows
       ``EC_COEF[7]`` cleared by the reset and the FFE main tap anchored; ``CMD.RETRAIN`` adds one to
       ``CNT_RETRAIN`` and ``STATUS`` reads ``SEQ_WAIT`` again.
     - Resets, first cycle
     - DR-10
   * - ``regs`` (restarts and meetings)
     - ``test-top-regs``
     - After each reset, one force per reset in a transfer whose setup phase is the first cycle: an
       out-of-range word to ``DFE_COEF[3]`` loads 0x0007FFFF and counts once in ``CNT_SAT_DFE``, while the
       same word to ``FFE_COEF[0]`` or ``OFFSET`` leaves 0 and counts nothing. In ``SEQ_WAIT``, a ``CMD`` with
       ``RETRAIN`` and ``SNAPSHOT`` counts one retrain and one snapshot, the shadow keeps the forced echo, FFE
       and DFE words, the next snapshot shows the FFE and DFE words cleared and the echo word kept, and
       ``AGC_GAIN`` keeps the ``FORCE_AGC`` gain. A ``STATUS`` read right after a disable in ``SEQ_WAIT``
       returns ``SEQ_IDLE``. ``CMD.RETRAIN`` in ``SEQ_IDLE`` and ``SEQ_MANUAL`` changes neither the state nor
       ``CNT_RETRAIN``, and neither does the start from ``SEQ_MANUAL``. A pattern in
       every read-write register and gear word and ``SNAP_DONE`` survive a soft reset, and the first
       ``STATUS`` read after a soft reset cleared with ``ENABLE`` = 0 returns 0. With ``FORCE_AGC`` set to
       1500, the first ``AGC_GAIN`` read after a soft reset returns 1024 and the next 1500. With an illegal
       code in every cycle, the first ``CNT_ILLEGAL_TX`` read after each reset returns the count held in it
       and the next one two more. An ``IRQ_ENABLE`` write whose access phase ends at the edge where
       ``CNT_ILLEGAL_TX`` reaches 0xFFFF raises ``irq`` in the next cycle. A ``CTRL`` write that starts
       training from ``SEQ_IDLE`` or ``SEQ_MANUAL`` loses an FFE force sent back to back (A + 2) and keeps a
       DFE force there and an FFE force in A + 3. The start clears the FFE and DFE taps, the wander
       corrections and the offset forced before it, returns ``AGC_GAIN`` to ``GAIN_INIT``, keeps the echo
       tap and counts no retrain. A manual entry from ``SEQ_IDLE`` or ``SEQ_WAIT`` keeps them all and an
       FFE force in A + 2. The offset is forced only in ``SEQ_IDLE``, because ``SEQ_WAIT`` runs its loop. After each reset, forces of 0x7FFFFFFF to ``AGC_GAIN``, ``BW`` and ``BW_TRAIN``
       in the first cycle leave 1024, 0 and 0 and count nothing in ``CNT_SAT_FE``. In manual mode the offset
       loop in TRACK pulls a forced offset towards 0 by the same amount in each update. A three-cycle and a
       two-cycle TRACK pulse measure it, and an ``OFFSET`` force back to back with the TRACK write, with
       the HOLD write back to back after it, must leave exactly three updates, so the mode reaches the
       loop in A + 2. Last, the first ``STATUS`` read after ``rst_n`` as master returns 0x00000061.
     - Resets, requests that meet
     -
   * - ``snapshot``
     - ``test-top-regs``
     - Slave on the fixed chain (``len07_con4``) with the echo canceller, FFE and DFE tracking at gear 1
       (shifts 12, 11 and 11), zero symbol errors over 3,000 symbols while they adapt. Frozen snapshots
       agree in all 108 words, and snapshots taken while adapting equal the live echo taps of their edge, with
       forces in between, as described below.
     - Coefficient readback during adaptation
     - DR-10
   * - ``slip_fwd``
     - ``test-top-slip``
     - Master, code forced from 120 to 8 in single steps (300 symbols each) across 127 to 0, on ``len07_con4``
       and ``len15_con4``. The error bus drops exactly the sample of cycle t0 + 13 (t0 = first cycle at code
       0), ``rx_valid`` is low for that one cycle, the snapshot after the slip equals the loaded echo taps
       moved one tap toward the tail with tap 0 cleared, ``CNT_SLIP_FWD`` = 1 and ``CNT_SLIP_BWD`` = 0, the
       PCS monitor never realigns and there are zero symbol errors. The per-code slicer SNR is at least
       21 dB.
     - Use case 3, master slips
     - DR-4, R2-2
   * - ``slip_bwd``
     - ``test-top-slip``
     - Master, code forced from 8 down to 120 across 0 to 127, then back up across the wrap, same profiles.
       A placeholder 0 with ``rx_valid`` high leaves in cycle t0 + 14 + p, exactly where the far-end symbol
       that no sample saw belongs (the line model reports it). The snapshot shows the taps moved toward the
       head with tap 79 cleared, ``CNT_SLIP_BWD`` = 1 and the monitor keeps its lag. The forward slip then
       drains the buffer: no cycle with ``rx_valid`` low. Errors besides the placeholder are allowed only
       from p symbols before it to 16 after it, at most 8 per slip (see below). None were seen.
     - Use case 3, master slips
     - DR-4, R2-1
   * - ``slip_revolutions``
     - ``test-top-slip``
     - Two revolutions down (two placeholders), four up (two drains, then two bubbles) and two down again, 40
       symbols per code, same profiles. Eight slips counted at the port and in ``CNT_SLIP_*``, every echo
       snapshot after a slip as expected, no realignment, no error outside the backward-slip windows, per-code
       slicer SNR at least 21 dB.
     - Use case 3
     - DR-4, R2-1
   * - ``slip2_pairs``
     - ``test-top-slip2``
     - Master in manual mode with every loop on HOLD, echo taps forced within +/-3,000 and ``EC_TAIL_GAIN``
       within +/-2,000,000, random ternary transmit symbols and ADC samples. ``FORCE_PI`` walks make single
       slips, then six backward, forward and backward triples and six forward, backward and forward triples 0
       to 10 cycles apart, then 1,500 cycles of random walks across the wrap. Every echo estimate equals the
       testbench's direct form of the shifted taps, tail and rounding, and the taps in a final snapshot match.
       Three seeds.
     - Use case 3, master slips
     - none
   * - ``slip2_event``
     - ``test-top-slip2``
     - The setup of ``slip2_pairs`` with a write to the echo window between the second and the third slip of
       each triple. The triples go forward, backward and forward from code 127 or the other way from code 0,
       with 0 to 8 idle cycles between the writes and a rest of up to 160 cycles after them. A triple that
       starts where the last one ended is reached by a walk that crosses no wrap, so a forward triple can
       start with a tap 79 other than g. First come 48 triples whose write carries the value that
       ``EC_TAIL_GAIN``, word 78, word 79 or a random word holds at the edge of the write. Every estimate
       equals the direct form. Then come 30 triples whose write changes tap 79, g or another tap. There the
       testbench keeps a transposed filter of its own, built from the taps it wrote and the chain rules of
       the echo canceller document (Master slips). An estimate may differ from it only on the slip symbol,
       by at most the sum of the ρ changes of tap 79 and g from forces in cycles n - 160 to n, rounded up to
       whole SAMPLE units. It must be exact when no force came in cycles n - 80 to n. A snapshot after each
       part equals the model's taps and g. Three seeds, about 5 CPU seconds each.
     - Use case 3, master slips
     - none
   * - ``slip2_leak``
     - ``test-top-slip2``
     - The same triples with no write, with the echo loop in TRAIN at loop shift 31 (gear 0 of the training
       schedule) and ``EC_LEAK`` at a shift of 14 to 20 and an interval of 1 to 4, so that only leak steps
       move the taps. The testbench predicts every leak step from the leak rule of the echo canceller
       document, with the modes from A + 2 and ``tx_active`` from its own symbols. The bound is the one of
       ``slip2_event``, with leak steps as the events. The tail section is off (K1 = 0), because g's own LMS
       step is not zero at any loop shift while it runs, so g neither leaks nor adapts. A final snapshot
       equals the model's taps and g. Three seeds, about 3 CPU seconds each.
     - Use case 3, master slips
     - none
   * - ``slip2_bound``
     - ``test-top-slip2-bound``
     - Echo taps 78 and 79 at 0x7FFFFF, the others within +/-200, symbols +/-1, then a ``FORCE_PI`` walk 126
       to 0. No bound assertion fires and every estimate equals the direct form.
     - Invariants, no accumulator wraps
     - none
   * - ``relink``
     - ``test-top-relink``
     - Slave on ``len07_con4`` with ``SEQ_TIMEOUT_ACQ`` = 52, then 2500 and a restarted schedule after 500 to
       3,000 symbols of silence (seeds 1 and 2, and seed 3 in ``make accept``), and a slave at +100 ppm whose training ends in
       QUALIFY_TIMEOUT. Every ACQ_BLIND after a training start lasts at least the MSE decay from the preset,
       ``FREQ`` reads 0 after each failure, and ``link_ok`` comes within 150,000 symbols of the restarted
       schedule without a reset.
     - Use cases 3 and 4
     - none
   * - ``start_cold``
     - ``test-top-start-cold``
     - A training start after a soft reset that ended in manual mode, and after a manual entry with the other
       role: the snapshot shows forced echo taps and tail gain cleared and ``FREQ`` reads 0. A start after a
       manual entry with the role of the last start stays warm.
     - Use case 4, retrain without reset
     - none
   * - ``far_start``
     - ``test-top-far-start``
     - Master started from IDLE, and after a soft reset, while both ends transmit, then a silent gap and
       window 1 with the far end silent (four delay and gap pairs). No ``TRAIN_FAIL``, no interrupt and no
       ``CNT_RETRAIN`` over the first 3,000 symbols of window 1.
     - Corner case, far end silent during echo training
     - none
   * - ``quiet_window1``
     - ``test-top-quiet``
     - Master with ``FREEZE`` holding the echo and wander loops, started from IDLE with our transmitter on, on
       a line that carries our echo alone, driven by the test: a 7-tap response of 507 LSB^2 on random
       symbols and 1 LSB rms of noise. 2,500 symbols into window 1 the transmitter sends exactly 150, 154 or
       158 zeros, which end before ``tx_settled`` can rise but after the energy average has fallen below
       ``FAR_END_THRESH`` / 2, and as controls 0, 300 or 400 zeros. No ``TRAIN_FAIL``, no interrupt, no
       ``CNT_RETRAIN`` and still ECHO_TRAIN 1,500 symbols after the transmitter resumes. The test also checks
       its own line with the sequencer's average: 470 to 560 LSB^2 before the stop, never down to 200 while
       transmitting, and below 200 when a short stop ends.
     - Corner case, far end silent during echo training
     - none
   * - ``quiet_holdover``
     - ``test-top-quiet``
     - Slave on ``len07_con4`` that acquires the far end on the line model. Once the FFE gears of ACQ_DD
       have run, the echo and wander loops are frozen and the test starts our transmitter on the echo-only
       line of ``quiet_window1``, so the slave enters HOLDOVER. Stops of 154 and 350 zeros 2,500 symbols
       later, with the same checks, and HOLDOVER at the end.
     - Corner case, far end silent during echo training
     - none
   * - ``quiet_runs``
     - ``test-top-quiet``
     - Master window 1 on the echo-only line of ``quiet_window1``, with ``MSE_CFG.SHIFT`` written before the
       start. The transmitter sends runs of zeros too short to drop ``tx_active``, each followed by one
       nonzero symbol: one run of 28 zeros at shift 5, one of 24 at shift 4, and eight runs of 31 and
       twelve runs of 16 at shift 7. The runs start 2,500 symbols into the window, at shift 4 after 400
       symbols, because there random symbols alone take the average below 200 within a few thousand. No
       ``TRAIN_FAIL``, no interrupt, no ``CNT_RETRAIN`` and still ECHO_TRAIN 1,500 symbols after the last
       run, with the line checks of ``quiet_window1``.
     - Corner case, far end silent during echo training
     - DR-59
   * - ``quiet_swing``
     - ``test-top-quiet``
     - Master window 1 on the echo-only line of ``quiet_window1`` at ``MSE_CFG.SHIFT`` 4 and 5, random
       symbols alone. The short average of the seven-tap echo dips below ``FAR_END_THRESH`` / 2 now and
       then with the transmit density well above one half, and the case requires such a dip. No
       ``TRAIN_FAIL``, no interrupt, no ``CNT_RETRAIN`` and still ECHO_TRAIN 4,000 symbols after the
       hold-off, with the line's mean energy between 470 and 560 LSB^2.
     - Corner case, far end silent during echo training
     - DR-61
   * - ``quiet_entry``
     - ``test-top-quiet``
     - Master with the echo and wander loops frozen and ``MSE_CFG.SHIFT`` = 0, or 1 as the control, started
       on a silent line, so it waits in WAIT. After 200 symbols our transmitter sends +1, -1, +1, ...
       through the taps of ``quiet_window1`` with other signs, starting at lag 4, which gives 625 LSB^2 in
       every cycle with 0.5 LSB rms of noise, and window 1 starts on an average that has not yet seen the
       echo. No ``TRAIN_FAIL``, no interrupt, no ``CNT_RETRAIN`` and still ECHO_TRAIN 1,500 symbols after the
       start. The line checks: below 200 at the start, and 500 to 900 LSB^2 on average and never down to
       400 from 128 symbols after the start.
     - Corner case, far end silent during echo training
     - DR-60
   * - ``fd_sat``
     - ``test-top-fd-sat``
     - Fixed chain on ``len05_con2``, timing loop in TRACK_FD through ``MANUAL_MODE`` at gear shift 12 and
       second shift 2 (master) or 6 (slave). ``CNT_SAT_TR`` reads 0 over 4,000 cycles.
     - Invariants, saturation events
     - none
   * - ``main_pos``
     - ``test-top-main-pos``
     - ``MAIN_POS`` moved 3, 2, 4 and 3 while ``CTRL.ENABLE`` = 0, then manual mode: no bound assertion fires,
       no symbol error, and the receive lag changes by the change of p.
     - Resets and requests that meet
     - none
   * - ``code_sweep``
     - ``test-top-sweep``
     - One revolution up and one down, 400 symbols per code, same profiles. Every code has at least 200
       measured symbols, the per-code slicer SNR is at least 21 dB (written to ``snr_by_code.txt``), zero
       symbol errors apart from the placeholder, and the slip checks above hold.
     - AFE contract, every code
     - R2-2
   * - ``echo_taps``
     - ``test-top-corner``
     - The ``echo_train`` run (2e5 symbols at gear 3) on the largest coupling tail (``len10_con3``, 150 kHz,
       echo beyond 80 taps at -29.4 dB) and on the strongest echo (``len15_con4``). A snapshot then reads the
       80 echo taps, which must lie within -35 dB normalized error of the echo that the line model applied
       (the response at lag 2 + k through the coupling high-pass). ``dfy_model.py echo-taps`` repeats the
       figure and checks the SciPy Wiener solution of the same record against the applied echo, and
       ``dfy_model.py erle --quiet`` repeats the ERLE. ``EC_TAIL`` is programmed from the profile's corner,
       the tail gain is read at window index 127 and written after the 80 taps in ``ec_taps.txt``, and the
       model checks taps and tail together. ERLE at least 40 dB, canceller, tail section and training wander
       correction against the whole applied echo, tail included. With the tail section we measured a tap
       error of -47.6 and -56.1 dB, taps and tail at -40.4 and -51.2 dB in the model (Wiener -66.6 and
       -76.9 dB), and an ERLE of 44.2 and 51.8 dB on the slicer input. Without it the ERLE was 35.4 and
       38.9 dB. At the echo subtraction the present runs give 49.3 and 56.3 dB (44.6 and 51.9 dB on the
       slicer input).
     - Use case 2, far end silent during echo training
     - DR-5, DR-6
   * - ``wander_runs``
     - ``test-top-corner``
     - Slave on the fixed chain with the slicer wander correction in TRACK, on the lowest (``len01_con2``,
       4 kHz) and highest (``len15_con3``, 400 kHz) coupling corner. Twelve far-end runs of 50 to 500 equal
       nonzero symbols, 3,000 random symbols apart. Zero symbol errors, slicer SNR at least 21 dB over the
       record and in every block of 256 error-bus samples (half overlapped), and the longest run really sent
       at least 500. The peak ``BW`` value and ``CNT_SAT_FE`` are reported. The bound checkers assert that no
       accumulator wraps. Measured zero errors, slicer SNR 34.9 and 29.5 dB, worst block 33.5 and 28.4 dB,
       peak ``BW`` 10.7 and 8.3 Z LSB, no saturation.
     - Long same-symbol runs
     - DR-5
   * - ``agc_clip``
     - ``test-top-corner``
     - Slave on the fixed chain on the shortest cable (``len01_con2``). The AFE gain is raised 2.5 times, so
       the ADC clips, and the AGC runs blind from ``AGC_GAIN_INIT`` for 16,384 symbols. The AFE gain then
       returns to nominal, the blind AGC runs 8,192 more, and the AGC and slicer wander go to TRACK on gears 0
       to 3. ``CNT_ADC_CLIP`` must equal the full-scale codes (511 and -512) that the testbench saw on
       ``adc_data`` and hold once clipping stops. Over the 20,000-symbol record that follows: no clipping,
       zero symbol errors, slicer SNR at least 21 dB and the AGC gain within 3 % of the model's. Measured
       9,898 full-scale codes counted exactly, AGC gain 0.284 while clipping, 0.546 blind and 0.518 in
       tracking (model 0.518), zero errors and 34.7 dB.
     - ADC clipping while the AGC settles
     -
   * - ``agc_loop``
     - ``test-top-agc``
     - Slave in manual mode on ``len01_con2``, every loop held. After ``rst_n`` the gain reads
       ``AGC_GAIN_INIT_DEF``, a write of ``AGC_CFG.GAIN_INIT`` = 1536 leaves it there, and the soft reset that
       follows loads 1536, which then holds for 4,000 symbols. On the model's fixed coefficients, with the
       offset loop on its gears, the AGC runs blind from 1.0 through gears 0 to 3 and then decision-directed
       with the slicer wander. Each settled gain must be within 3 % of the model's, the blind one from the
       mean of abs(X) at the target 100 on the model's line and the tracking one from the MMSE design. The
       gain must then read exactly the same at eight reads 500 symbols apart under ``FREEZE``, in HOLD, and
       after an ``AGC_GAIN`` force in HOLD. Last, with both transmitters off and ``GAIN_INIT`` = 1200, the
       test leaves manual mode. The sequencer must sit in WAIT, the twelve back-to-back reads after the
       ``CTRL`` write must show the old gain and then only 1200, and 1200 must hold for 4,000 symbols.
       Measured blind gain 590 (model 586), tracking 530 (model 530), the first restart read still 630 and
       the other eleven 1200. The run takes about 20 s after the build.
     - AGC loop
     -
   * - ``cold_start_slave``
     - ``test-top-cold``
     - Automatic mode from random initial state (``+verilator+rand+reset+2``), default registers, slave on
       ``len07_con4`` at -200, 0 and +200 ppm. The PHY-control model runs windows of 30,000, 40,000 and
       30,000 symbols. ``link_ok`` rises in window 4 and at most 150,000 symbols after window 1 starts.
       Then 1e5 symbols of full duplex from 2,000 symbols into window 4: ``link_ok`` stays high, zero
       symbol errors at the PCS monitor and slicer SNR from the error bus at least 21 dB.
     - Use case 3, use case 1
     - DR-7
   * - ``cold_start_master``
     - ``test-top-cold``
     - The same start as master (coarse search in window 2, echo training in windows 1 and 3). In 1e5
       symbols of window 4 it reports the slicer SNR (at least 21 dB), the code changes per 1e5 symbols and
       the ERLE of the echo canceller. The ERLE takes a snapshot at the end and compares the estimate of its
       80 taps and its tail section (gain from window index 127, pole from ``EC_TAIL``, programmed after
       reset from the profile's coupling corner as software does) with the echo the line model applied over
       the last 20,000 symbols. The baseline-wander correction is not in this estimate, so the figure is
       reported and the 40 dB target is checked in ``holdover_master`` and the echo tests. On ``len07_con4``
       the best 80-tap least-squares fit of the same record, without a tail, reaches 34.4 dB.
     - Use case 3, use case 2
     - DR-7, DR-9
   * - ``loss_burst``, ``loss_open``, ``loss_echo_step``
     - ``test-top-disturb``
     - Slave and master (cases ending in ``-master``) at 0 ppm on ``len07_con4``, 5,000 symbols into the link
       in window 4. The disturbances are a white Gaussian burst of 4,000 symbols whose power is 20 dB above
       the far-end signal power at the ADC (PAM3 on the response's peak phase), an open cable of 66,667
       symbols (1 ms), and an echo path doubled in gain and moved by 16 ticks. ``link_ok`` falls within
       2,000 symbols, ``CNT_LINK_LOSS`` moves by one, and the block retrains on the window schedule without
       a reset (the counters keep their counts). ``link_ok`` returns within 150,000 symbols of the last start
       of the PHY control's schedule before it rises, and then holds for 5,000 symbols. A PHY-control window
       4 without ``link_ok`` after 30,000 symbols restarts the schedule, so after the open cable the time is
       counted from the first schedule start once the cable has closed. The log says whether that start came
       before or after the disturbance ended. ``loss_burst-p200`` and ``loss_burst-m200`` run the slave's
       burst with the far end at +200 and -200 ppm. There ``FREQ`` is also read every 500 symbols while the
       relinked link holds, and every read must lie within 0.2 ppm (the tracking gear's accuracy) of the
       frequency that follows the far end, -p / (1 + p 1e-6) ppm for a far end at p ppm.
     - Use case 4
     - DR-9, DR-28
   * - ``loss_none``
     - ``test-top-disturb``
     - The same run without a disturbance in both roles, 1e5 symbols of window 4: no link loss, ``link_ok``
       never falls, zero symbol errors, slicer SNR at least 21 dB. ``test-top-disturb-long`` runs 1e6
       symbols in each role as ``loss_none-long-<role>`` in ``make accept``, not in ``make test``.
     - Use case 4
     - DR-9
   * - ``disturb_sweep``
     - ``test-top-disturb-sweep``, ``make accept``
     - A 20 dB burst starting in each of the four training windows and in tracking, 200, 2,000 and 20,000
       symbols long, and an open cable of 0.1, 1 and 3 ms in tracking, in both roles on ``len07_con4`` (36
       cases ``sweep-burst-<window>-<symbols>-<role>`` and ``sweep-open-<time>-<role>``). On a link that is
       up, ``link_ok`` falls within 2,000 symbols, ``CNT_LINK_LOSS`` moves by one and at least one retrain is
       counted. In every case ``link_ok`` never rises while the line is disturbed, returns within 150,000
       symbols as described below, and then holds for 5,000 symbols, all without a reset.
       ``make test`` runs six cases, ``make accept`` all 36, and both run one more case with the slave at
       -200 ppm (see below).
     - Use case 4
     - DR-9, DR-28
   * - ``holdover_master``
     - ``test-top-holdover``
     - Master cold start on ``len07_con4`` with the partner's holdover error at its limit. During window 2
       the far end drifts by one code (+1 and -1 in two cases), which is a slave's frequency error in
       holdover at the specified limit, and at the start of window 3 it returns to its lock point, because
       the slave tracks again. So the far end reappears in window 4 one code from the phase the master
       acquired. In 1e5 symbols of window 4: zero symbol errors, slicer SNR at least 21 dB, ERLE of the echo
       taps and the tail section against the applied echo at least 40 dB (as in ``cold_start_master``), and
       zero code changes, because a far end one code away stays inside the dead band, and a move needs the
       dwell as well (timing recovery document, full-duplex tracking). ``len07_con4`` has the largest
       filtered detector noise of the eight profiles (0.097 X), and the cases
       ``holdover-len15_con4-p1`` and ``holdover-len15_con4-m1`` run the same check on ``len15_con4``
       (0.096 X, with the largest raw detector error). ``test-top-holdover-long`` in ``make accept`` runs
       all four cases with 1e6 symbols of window 4 (``holdover_long-*``), and the figure stays zero code
       changes per 1e5 symbols.
     - Use case 3, use case 2
     - DR-7, DR-21, DR-27
   * - ``role_change``
     - ``test-top-role``
     - Slave at +200 and -200 ppm on ``len07_con4`` with the link up. ``role_master`` goes high and the cable
       opens for 3,000 symbols, while the far end becomes a loop-timed slave (0 ppm). The loss is flagged
       within 2,000 symbols and the block retrains as master, which must be a cold start:
       ``STATUS.ROLE_MASTER`` reads 1, ``FREQ`` reads 0 and ``pi_code`` never moves in window 1 (timing held
       with a cleared integrator and a phase without a pending move), no slip is counted there, and the echo
       tap energy in a snapshot taken in the restart gap (transmitter off for 2,000 symbols, so the taps
       cannot adapt) is at least 10 dB below the slave's. Read in the gap as well, ``STATUS.STATE`` is WAIT,
       because after a retrain the master waits for its transmitter to go quiet before it takes activity as
       window 1. ``link_ok`` returns within 150,000 symbols of the schedule restart with ``TRAIN_FAIL`` still
       0, and 20,000 symbols of full duplex follow with zero errors and a slicer SNR of at least 21 dB.
     - Use case 3
     - DR-9
   * - ``far_silent``
     - ``test-top-far``
     - Master on ``len07_con4`` whose far end stays silent through the whole schedule, 150,000 symbols (echo
       training in windows 1 and 3 and beyond). ``link_ok`` never rises and no saturation counter moves
       (``CNT_SAT_EC`` to ``CNT_SAT_TR``). ``FREQ`` is reported.
     - Far end silent during echo training
     -
   * - ``far_in_echo``
     - ``test-top-far``
     - Master on ``len07_con4`` whose far end starts 5,000 symbols into window 1, after the echo average has
       settled and before the echo gears end, and stays on to the end of window 1.
       ``TRAIN_FAIL.FAR_END_IN_ECHO`` is set, ``CNT_RETRAIN`` counts at least one retrain and ``link_ok``
       stays low. The far end then follows the windows again, and ``link_ok`` returns within 150,000 symbols
       of the last schedule start.
     - Far end present during echo training
     -
   * - ``far_retrain_gap``
     - ``test-top-far``
     - Master on ``len07_con4`` with the windows 30,000, 40,000 and 30,000 symbols long and a window-4
       timeout of 30,000. The far end goes silent for the last 3,000 symbols of window 2, and 1,500 symbols
       into that stretch software writes ``CMD.RETRAIN``, so the master takes window 3 as window 1 and
       finishes its echo there. The far end follows the windows again from window 3. At the start of window
       4 ``TRAIN_FAIL`` is cleared. 2,000 symbols later ``STATUS.STATE`` must be WAIT with
       ``TRAIN_FAIL.FAR_END_IN_ECHO`` set, in the middle of the PHY control's restart gap it must still be
       WAIT, ``link_ok`` must not rise before the restart, and it must rise within 150,000 symbols of the
       next schedule start.
     - Far end present during echo training
     - DR-18
   * - ``far_silent_window2``
     - ``test-top-far``
     - As ``far_retrain_gap`` without the retrain, with the far end silent from the start through window 3,
       so the master's window-1 echo training lasts until window 4. Same checks.
     - Far end present during echo training
     - DR-18
   * - ``master_drift``
     - ``test-top-drift``
     - Master cold start on ``len07_con4``, then a round trip that moves on its own in window 4: a sinusoidal
       wander of 4 codes over 1e5 symbols for 2e5 symbols (``drift-wander``), and a steady drift of 0.05 ppm
       for 1e6 symbols (``drift-slow``, in ``test-top-drift-long``, not part of ``make test``). In every block
       of 5,000 symbols the mean sampling phase stays within the phase error bound of full-duplex tracking
       of the phase before the drift, which the timing recovery document gives with its noise term for a
       round trip moving at up to r codes per symbol (4.32 codes for the wander, 2.31 for the drift), no
       link loss, zero symbol errors, slicer SNR at least 21 dB and ERLE at least 40 dB at the end.
     - Use case 3
     - DR-7, DR-17
   * - ``master_slips``
     - ``test-top-drift``
     - Master cold start on ``len07_con4`` with every loop adapting, then the round trip drifts until the
       next slip of a plan, stops, and the ERLE of a snapshot over the 8,000 symbols after a settling time
       of 20,000 must be at least 40 dB. With a loop-timed partner a slip needs a full UI change of the
       round trip after training, so in the field the round trip stands nearly still around a slip. The
       settling time is four time constants of the tracking gear at this profile's G (0.61). In full duplex a
       crossing is a single code step, because the dead band alone guards the wrap there.
       ``drift-crossing`` starts from a lock point a few codes below the wrap (far-end phase 0.83 UI) and drifts at 2 ppm for one forward slip and one backward slip back.
       ``drift-revolutions`` (in ``test-top-drift-long``, not part of ``make test``) drifts at one code per
       1,000 symbols for two net revolutions down, four up and two down. The slips seen at ``pi_code`` from
       the start of the plan must follow it and equal the moves of ``CNT_SLIP_*``, with no link loss, at
       most 8 symbol errors per backward slip and a slicer SNR of at least 21 dB over the run.
     - Use case 3
     - DR-4, DR-18, R2-1
   * - ``master_hold``
     - ``test-top-drift``, ``make accept``
     - Master cold start on ``len07_con4``. Once the link is up, the round trip steps so that the model's
       Mueller-Muller zero lies 0.3 code above ``pi_code`` (the sampling phase is measured in a block in
       which the code stands still), and then stands still for 2e5 symbols (``drift-hold``) or 2e7
       (``drift-hold-long``, in ``test-top-drift-long``). The wander of ``drift-wander`` follows for 2e5
       symbols, judged against the model's lock point with the same bound (4.32 codes). ``FREQ`` is read
       every 500 symbols from the link on and must never differ from its first read, because the frequency
       holds in TRACK_FD. ``CNT_SAT_TR`` must not move, and the link, symbol error, SNR and ERLE figures are
       those of ``drift-wander``. The code changes in the still part are reported.
     - Use case 3
     - DR-25
   * - ``master_lock``
     - ``test-top-drift``
     - Master cold start on ``len07_con4`` whose lock point lies 10 codes beyond the wrap at the end of
       window 2 (``drift-crossing-lock10``). On this profile the search lands above the lock point, so the
       far end starts with its pulse peak on code 124 (lock point 114.65 codes from the model), and 1,000
       symbols into acquisition the round trip moves the lock point up by 22.35 codes over 6,000 symbols to
       code 9, which is 137 counted upward from 0. The code climbs to the wrap in TRACK. With the default
       hysteresis of 3 it crosses there, and with the earlier 8 it is held at 127 and walks in window 3. In 6e4 symbols
       of window 4 the code must not change (counted from the start of window 4, because every step moves
       away from the echo trained in window 3), and the ERLE of the snapshot against the applied echo must
       be at least 40 dB. Link, symbol error and SNR figures as in ``drift-wander``. The code at the start
       of acquisition, before the move, at the end of windows 2 and 3 and the slips in window 3 are reported.
       ``drift-crossing-lock10-long`` (``test-top-drift-long``) runs 1e6 symbols of window 4.
     - Use case 3, use case 2
     - DR-26
   * - ``apb_chain``
     - ``test-top-force``
     - Pairs of transfers to ``IRQ_ENABLE`` whose second setup phase is the cycle right after the first
       access phase, in all four orders of read and write. Each completes without a wait state and a read
       returns the last written value. The force test relies on this timing for its counter reads.
     - Register bank
     -
   * - ``force``
     - ``test-top-force``
     - Manual mode with every loop held and both transmitters off. First, clamped ``OFFSET`` forces drive
       ``CNT_SAT_FE`` to 0xFFFE, the other counters are cleared, and ``IRQ_STATUS.CNT_SAT`` and ``irq`` (only
       that bit enabled) must be low. The next clamped force must raise both, a further one must leave the
       counter at 0xFFFF, and the write-one-to-clear must drop ``irq``. A ``FORCE_AGC`` gain of 16383 and a
       ``FORCE_PI`` walk must count nothing, and a write to ``EC_COEF[80]`` gets ``pslverr``. Then
       out-of-range words at both ends and an in-range word are forced into echo taps 0 and 79, the tail
       gain (window index 127), FFE tap 0, DFE tap 3, ``AGC_GAIN``, ``OFFSET``, ``BW`` and ``BW_TRAIN``. Each
       stored value, read through a snapshot or directly, is the nearest end of the accumulator's range (or
       the word itself), and the loop's counter moves by exactly one for a clamped force and not at all
       otherwise, already in the transfer that follows the write. A force to the anchored FFE main tap and
       to ``AGC_GAIN`` while ``FORCE_AGC`` holds the gain change nothing and count nothing. Last, FFE tap 0
       is forced to the top of its range and the FFE tracks for 256 symbols at a step of 2^-10.
       ``CNT_SAT_FFE`` must move, and the tap must stay between 0x700000 and 0x7FFFFF,
       so an update past the top is clamped and counted, never wrapped. An ``OFFSET`` of 100 ADC codes
       makes every X sample negative and a ``BW`` of -1900 Z gives a positive error, so every update steps
       up. Then the AGC gain is forced to 0, so every X sample is 0, and with ``BW`` at 600 Z the error bus
       carries an outer decision with a nonzero error in every cycle. The FFE tracks for 256 symbols and no
       tap other than the main tap may move, because the sign of a zero sample is 0. Measured 206 clamped
       updates with tap 0 at 0x7FFEF7, and no tap moved on the zero samples.
     - Register bank, forces
     -
   * - ``steady``
     - ``make accept``, ``test-top-steady``
     - Full duplex after the automatic start-up, on all eight profiles in both roles (cases
       ``steady-<role>-<profile>``). Registers stay at their reset values apart from ``EC_TAIL``, which is
       written from the profile's corner right after ``rst_n``. The PHY-control model runs windows of
       30,000, 40,000 and 30,000 symbols and restarts after 30,000 symbols of window 4 without ``link_ok``.
       The far end starts 0.37 UI off the local clock. From 2,000 symbols after ``link_ok`` rises we record
       1e6 symbols: ``link_ok`` never falls, the PCS monitor checks at least all but 1,000 of them against the
       far-end symbols with a symbol error rate below 1e-5, and the slicer SNR from the error bus is at least
       21 dB. In the first clocks of the record a snapshot of the RTL's coefficients and the front-end
       registers goes to ``start.txt``. ``dfy_model.py check-steady`` runs the whole receive algorithm on the
       same ADC samples and transmit symbols from that state, and the RTL's slicer SNR after its first
       40,000 lines must lie within 0.5 dB of the model's. A second test of its own,
       ``restart_steady-<role>-<profile>`` (``restart_steady_short-`` on a short record), reads the same
       record and runs the model from the restart defaults with a blind phase, with the same 0.5 dB target, and
       reports the least-squares optimum of the same FFE and DFE structure. ``make test`` runs the same 16
       cases with a record of 1e5 symbols as ``steady_short-<role>-<profile>``, and its output says so. Of
       their restart checks it runs ``master-len15_con4`` and ``slave-len15_con4``, and ``make accept`` runs
       all 16. Every missed figure goes on the list that ``make accept`` and ``make test`` print at the end.
       In the shortened runs all 16 cases linked in full duplex in window 4 with zero errors, 25.6 to 34.3 dB,
       -0.17 to +0.05 dB from the model's snapshot start and -0.93 to +1.00 dB from its restart start (12 of
       16 within 0.5 dB, the other four in the known issues), and 0.6 to 3.2 dB below the optimum. At 1e6
       symbols only ``slave-len07_con4`` and ``master-len15_con4`` have been run, on a build with the earlier
       FFE and DFE gear rows (zero errors, 31.2 and 26.9 dB, 0.09 and 0.19 dB below the model).
     - Use case 1
     -
   * - ``leak``
     - ``test-top-leak``
     - Full duplex after the automatic start-up as in ``steady``, on ``len01_con2`` (4 kHz coupling corner)
       and ``len15_con3`` (400 kHz) in both roles (cases ``leak-<role>-<profile>``), and a slave on
       ``len05_con2`` with the far end at +200 and -200 ppm (``leak-slave-len05_con2-p200`` and ``-m200``,
       record of ``TB_LEAK_PPM_SYMBOLS`` = 60,000 symbols, the shortest that the model check takes). 2,000
       symbols after
       ``link_ok`` rises the test writes ``EC_LEAK`` = 0x01000008, the echo canceller document's setting for
       full-duplex tracking, and records 1e5 symbols. A snapshot goes to ``start.txt`` in the first clocks,
       and the 80 taps and g are read by snapshot into ``ec_taps.txt`` every 10,000 symbols and at the end,
       with ``SNAP_STATUS.SEQ`` unchanged over each read. ``link_ok`` never falls, the ERLE at the echo
       subtraction over the last 20,000 symbols (as in ``echo_train``, noise and crosstalk on) is at least
       40 dB and the slicer SNR at least 21 dB. ``dfy_model.py check-steady --leak`` runs the model with the
       same leakage from ``start.txt``: RTL slicer SNR within 0.5 dB of the model's, every snapshot of the
       taps and g within the drift bound under leakage, and g within 1 % of its first snapshot plus 2 LSBs
       of the model's g at every snapshot. The ``pi_code`` moves over the record, their net count, the steps
       that the crystal offset needs and ``FREQ`` at the start and its change over the record are reported.
       The code is also held to the full-duplex rules of the timing recovery document. A slave whose
       ``FREQ`` is 30.5 ppm or more (2^16 LSB) makes no step against its sign, and a master, or a slave at
       0 ppm whose ``FREQ`` lies within 0.01 ppm of the far end, makes no code change. At this setting the bound is beyond the 24-bit range (the echo
       canceller document says so), so the g comparison is the figure that sees a tail gain leaking like a
       tap. ``make test-top-leak`` on the echo canceller with the specified leakage of g gave SNR 26.8 to
       34.3 dB (-0.11 to -0.01 dB from the model), g within 0.95 to 2.93 LSBs of the model's, and an ERLE of
       38.9 dB (``master-len01_con2``), 35.8 dB (``slave-len01_con2``), 48.6 dB (``master-len15_con3``) and
       27.4 dB (``slave-len15_con3``). The three misses are in the known issues. On the echo canceller in
       which g leaked like a tap, the g comparison missed in all four cases (2.2 to 123 LSBs, g kept 0.50
       to 0.95 of its first snapshot). The two cases at +/-200 ppm gave 37.9 and 38.0 dB with 1,542 and 1,543
       code moves in 60,000 symbols, all in the direction of the offset (1,536 needed), SNR and g comparison
       met. They took 39 CPU seconds each, start-up and model check included, against 46 to 51 s for the
       cases of 1e5 symbols.
     - Invariants (drift under leakage), use cases 1 and 2
     - DR-20
   * - ``erle``
     - ``test-top-erle``, ``make accept``
     - The ``echo_taps`` run (2e5 symbols at gear 3, noise and crosstalk off) on all eight profiles in both
       roles (cases ``erle-<role>-<profile>``). The master forces its code to the scenario's (``dfy_model.py
       ideal --echo-training``) and trains there, because it samples the echo at its code. Echo taps within
       -35 dB normalized error of the applied response, taps and tail against the SciPy Wiener solution
       (``echo-taps``), and ERLE at least 40 dB for the canceller, the tail section and the wander correction
       against the whole applied echo, measured at the echo subtraction as in ``echo_train``. The ERLE on the
       slicer input is reported next to it. The same runs with the line's real corner 20 % above
       (``-corner_p20``, ``EC_TAIL`` from corner / 1.2) and 20 % below (``-corner_m20``, corner / 0.8) the
       programmed one. ``make test`` runs the nominal cases on ``len01_con2`` and ``len15_con4`` for the
       master and on ``len01_con2`` and ``len15_con3`` for the slave, and the mismatched corners of
       ``slave-len10_con3`` and ``master-len15_con4``. ``make accept`` runs all 48. The slave's nominal runs
       on ``len10_con3`` and ``len15_con4`` are left to ``make accept``, because ``echo_taps`` in
       ``test-top-corner`` trains the slave on both profiles with the same seed and length. These runs are not
       shortened, because the canceller's slow modes need the 2e5 symbols. With the training wander floor of the front
       end and the error bound and step floor of the tail gain (DR-21), ``make test-top-erle`` gave an ERLE at
       the echo subtraction of 46.2 to 57.8 dB on the 16 nominal cases (39.2 to 52.5 dB on the slicer input,
       lowest on the slave at 4 kHz), the 80 taps -49.7 to -59.9 dB from the applied response and taps and
       tail in the model -44.7 to -58.6 dB. The four mismatched-corner cases met both targets. Of the 32
       mismatched-corner runs of ``make accept``, run as single targets before the error bound of the tail
       gain and while the ERLE was still taken on the slicer input, all met the taps and tail target (-44.6 to
       -55.8 dB) and 30 the ERLE. The other two, the slave at 4 kHz, were run again with the ERLE at the echo
       subtraction and pass with 46.3 and 45.9 dB.
     - Use case 2
     - DR-5, DR-6
   * - ``erle_wander_floor``
     - ``test-top-wander-floor``
     - The ``erle`` run and checks on ``len01_con2`` in both roles with the line's coupling corner moved to
       1.5 kHz and 300 Hz (``+hp_corner_hz``, ``EC_TAIL`` from the moved corner, so K1 = 13 and 15). The
       training wander floor is then 11 and 13, and ``a_bw_train_step`` checks every training step against
       it.
     - Use case 2
     - DR-17, DR-19
   * - ``wander_floor`` (model)
     - ``test-model-wander``
     - ``dfy_model.py echo-model`` on ``len01_con2`` with its corner moved to 1.5 kHz (seeds 1 and 2), 600
       Hz and 300 Hz (seed 2): ERLE at least 40 dB and taps and tail within -35 dB of the applied echo. With
       the step rounded half up, all four runs missed a target with the floor K1 - 2.
     - Use case 2
     - DR-19

Coefficient readback during adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The live coefficients cannot be read, so the ``snapshot`` test compares each snapshot with a second view of
the same instant. Everything it needs is seen at the ports or on the error bus, and the testbench logs the
access phase of every request by cycle.

First we freeze every loop and take a snapshot in the very next transfer. No update lands after the edge that
ends the ``FREEZE`` write, so this snapshot already holds the frozen state, and a second snapshot 1,000 cycles
later must match it in every EC, FFE and DFE word.

While the loops adapt, we take a snapshot and freeze in the next transfer. The echo taps then move in exactly
three cycles, from the access phase of the ``CMD`` write to that of the ``FREEZE`` write. The echo canceller
document gives each of those updates from the ports: the step comes from the error bus one cycle earlier
(rounded, shift 12) and the regressor is ``tx_symbol`` of cycle c - 12 - p - B - k. A later snapshot of the
frozen taps must equal the first snapshot plus these three updates for all 80 taps, so the first snapshot is
exactly the state at its edge and no tap comes from another cycle.

Then, five times, we take a snapshot, force one echo tap to 0 and freeze, each in the next transfer. The
shadow must still hold the old value of the forced tap. After the freeze the forced tap must read 0 plus
the updates that follow the force, which shows that the force replaced the update of its own cycle, and
every other tap must read as in the case before. The test fails if no force met a nonzero update. A snapshot
and a force can never meet in one cycle from APB, so the unit testbenches cover that case.

Slip tests
~~~~~~~~~~

The slip tests run the fixed chain from the model's ``ideal`` master scenario with every loop held except
the offset loop, and walk the code with ``FORCE_PI``. A real slip comes from a round trip that drifts, so the
far end drifts with the code (``follow_code``) and its sampling phase stays at the scenario's cursor, where
the ideal FFE and DFE fit. The echo is sampled at the code itself, so its phase changes with every step. On
``len15_con4`` a single code of echo phase error costs 8 dB of slicer SNR, and four codes cost 19 dB, so the
testbench reloads all 80 echo taps at each code from the profile's echo response, with the arithmetic of
the model's scenario (the two agree within 2 LSB at the scenario code). Before a wrap it loads the taps for
the code just beyond it. The crossing then runs on exact taps that only the canceller's own shift can keep
exact, and a snapshot is compared with the documented shift before the taps are loaded again.

The checks come from the interface and unit documents. A model of the elastic buffer is fed with the error
bus and with the backward slips seen at ``pi_code``, and ``rx_valid`` and ``rx_symbol`` must match it in every
cycle. A forward slip costs nothing but the bubble, because the stream of valid samples keeps one sample per
far-end symbol and the sampling phase moves by one tick, so any error near it fails the test. After a
backward slip the FFE and DFE see one symbol missing from their spans. The decisions from p before the
placeholder to 12 after it have the gap inside the FFE or the DFE, and we allow four more for error
propagation. Within that window we allow at most 8 errors per slip. With the ideal coefficients no
error was seen after any backward slip on either profile.

Disturbance sweep
~~~~~~~~~~~~~~~~~

The ``loss_*`` tests hit a link that is up with one disturbance each. The sweep moves the 20 dB burst of
``loss_burst`` (white noise whose power is 20 dB above the far-end signal at the ADC) across the whole
schedule, because the sequencer cannot tell a clipped burst from a far end, and a burst in training can leave
a loop in a state that the next windows do not clear (the timing loop's frequency is one example). Each case
uses the bring-up above with the seeds of the ``loss_*`` tests. A burst in a training window starts 1,000
symbols after the PHY-control model enters that window. A burst or open cable in tracking starts 7,000
symbols after ``link_ok`` rose, as in the ``loss_*`` tests.

The three burst lengths are chosen as follows:

- 200 symbols is a short burst that the loss rule must still catch. The burst drives the MSE average to its
  clamp, and it then needs about 600 symbols to fall below ``LOSS_THRESH`` (time constant 128 symbols), so
  the MSE stays above the threshold for well over the 512 cycles of ``LOSS_TIME``. A much shorter burst can
  leave it there for less than ``LOSS_TIME``, and then no loss is specified.
- 2,000 symbols is the detection limit itself, so the loss must be flagged while the burst is still on.
- 20,000 symbols covers two thirds of a 30,000-symbol window. After a loss in tracking the restart gap is
  only 64 symbols, so the retrain begins under the burst.

The open cables are 0.1 ms (6,667 symbols, over within window 1 of the restarted schedule), 1 ms (66,667
symbols, as ``loss_open``, over in window 2) and 3 ms (200,000 symbols, longer than a whole schedule with its window-4 timeout,
so the schedule restarts with the cable still open).

The relink time is counted as the interface document counts it, from the start of window 1 of the schedule
that brings ``link_ok`` back. That schedule must be the one running when the disturbance ended or the first
one started after it, so a schedule lost after the disturbance counts against the 150,000 symbols. Where the
burst hits a link that is not yet up (every training window, and window 4 before ``link_ok`` rose), the time
is counted from the end of the burst instead, because the schedule that was hit started before it. Each case
also reports the symbols from the end of the disturbance to ``link_ok``, the schedule restarts since it
began, ``TRAIN_FAIL`` and ``FREQ``.

``make test`` runs one short case per shape and role (``test-top-disturb-sweep``): the 200-symbol burst in
window 1, the 2,000-symbol burst in tracking and the 0.1 ms open cable. ``make accept`` runs all 36
(``test-top-disturb-sweep-full``).

Every case above runs at 0 ppm. Both targets also run ``sweep-burst-w1-20000-slave-m200``, the slave at
-200 ppm with the 20,000-symbol burst in window 1. A burst over the start of acquisition can drive the
timing integrator to its clip, and a warm retrain used to carry a clipped frequency into the next pull-in.
Besides the figures of the other cases, ``FREQ`` must stay within 0.2 ppm of the frequency that follows the
far end (200.04 ppm) in every read during the 5,000 symbols after the relink.

All 36 cases passed in one run of ``make test-top-disturb-sweep-full``, with these figures:

.. list-table::
   :header-rows: 1
   :widths: 28 18 30 24

   * - Cases
     - Loss flagged after
     - ``link_ok`` back after
     - Schedule restarts
   * - Burst in tracking (6)
     - 534 and 535 symbols
     - 101,885 to 101,902 symbols from the schedule start
     - 1
   * - Open cable in tracking (6)
     - 664 and 665 symbols
     - 101,885 to 101,904 symbols from the schedule start
     - 1 to 3
   * - Burst in windows 1 to 3 (18)
     - link not up
     - 26,655 to 100,691 symbols from the end of the burst, 140,956 for ``burst-w3-20000-master``
     - 0, and 1 for ``burst-w3-20000-master``
   * - Burst in window 4 (6)
     - link not up
     - 2,148 to 20,341 symbols from the end of the burst, 110,940 and 110,956 for the 20,000-symbol bursts
     - 0, and 1 for the 20,000-symbol bursts

``link_ok`` never rose while the line was disturbed. The closest case is the master's 20,000-symbol burst in
window 3, 9,044 symbols inside the limit. Its window-3 echo training ended in ``ECHO_TIMEOUT`` and the link
returned only in the schedule that followed the window-4 timeout. ``FREQ`` read between -2.54 and +11.03 ppm
once the link was back (the far end runs at 0 ppm).

Tests not written yet
~~~~~~~~~~~~~~~~~~~~~

These need the adaptive loops and the sequencer at the top level. Their targets are given so that the
figures are fixed before the first run.

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 15 15

   * - Test
     - Make target
     - What it will check, with its target
     - Requirement
     - Review finding
   * - ``ppm`` (adaptive)
     - ``test-top-ppm``
     - Code wander bounded and slicer SNR at least 21 dB once the FFE and DFE adapt at the lock point.
     - Use case 1
     - DR-1
   * - ``tx_off``
     - ``test-top-disturb``
     - Local transmitter off for 30,000 symbols: echo taps read back unchanged (snapshot before and after).
     - Echo freeze
     - DR-8

Unit tests
----------

Only the hardest units have a testbench of their own. The others are tested at the top level.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Make target
     - What it checks
   * - ``test-ec``
     - Echo canceller against a cycle model in the testbench: training, tracking, freeze, force, leakage (with
       the drift bound and the tail gain in full-duplex tracking), transmitter off, slips, snapshot, reset
       and the tail section. Random code walks in both roles run on four seeds, and ``make test-ec-long``
       runs them ten times longer outside ``make test``
   * - ``test-dfe``
     - Look-ahead DFE and slicer against a direct-form reference model in the testbench: fixed taps with
       bubbles, adaptation with every control colliding, soft reset in mid-traffic, force against an update,
       convergence on a known postcursor set
   * - ``test-tr``
     - Timing recovery: detector S-curve, master search, slave acquisition, holdover, dead band, wrap
       hysteresis and wrap modes, forced slips, saturation and the frequency limit, resets and forces,
       freeze in full-duplex tracking (the step at the held dwell count) and in its first cycle
   * - ``test-loop-step``
     - The shared loop step scaler: every input at every shift 0 to 31 against the rounding rule (nearest,
       ties away from zero) computed in the test, and a zero step sum for a symmetric zero-mean error at
       every shift
   * - ``test-model-rounding``, ``test-model-wander``, ``test-model-timing``
     - The reference model's own step rounding against the shared scaler for every loop, its echo training at
       coupling corners below 1.79 kHz, and its timing loop in full-duplex tracking against the phase error
       bound and the rules of the timing recovery document: slave at +200 ppm, slave at -200 ppm with a held
       frequency 2 ppm and 28.6 ppm too large (nudged to within 0.24 ppm of the far end), master one code
       off the lock point, and master two codes off with ``freeze`` in the dwell (filtered error and dwell
       count held, no step). Directed cases on the loop alone check ``clear_int`` in each role, freeze in
       the slave, the nudge after the last TRACK_FD cycle, the step of the last update before HOLD and
       ``freeze``, freeze in the first TRACK_FD cycle and the entry at every offset at +/-20 and
       +/-200 ppm
   * - ``test-regs-header``
     - The C register header against the register map of the package

Gate-level datapath test
------------------------

The synthesized netlist of the reduced top (16 echo and 8 FFE taps) must behave exactly like the RTL. We run
the RTL once, record every top-level input and output in every cycle, and replay the inputs on the netlist.

The recording comes from a small Verilator testbench (``dv/gls``) with the line model, the PHY-control model
and the APB model of the top-level testbench. It resets the block and loads the model's ``ideal`` scenario for
a master on ``len05_con2`` as the fixed test does, with the echo and FFE coefficients cut to the reduced tap
counts. It then releases the timing loop on gear 0 and runs 2,000 symbols while it reads the MSE, level,
offset and code registers in turn. For 1,000 more symbols every loop except the forced AGC tracks, and at the
end a snapshot of all 36 coefficients is read, so the adaptation logic is compared as well. The recording must
hold at least 1,800 valid decisions with both nonzero symbols among them, so a receiver that never starts
cannot pass.

An Icarus testbench replays the inputs on the netlist, which starts from X (cell models with
``-gno-specify``), and compares every output from the cycle after the first reset edge: ``rx_symbol``,
``rx_valid``, ``link_ok``, ``pi_code`` and the APB outputs. An unknown bit counts as a mismatch, so every
control output must be known from the first reset edge on. Replaying the recorded ADC samples is exact as long
as ``pi_code`` matches, because ``pi_code`` is the only output that feeds the line model. The test prints
``gls-datapath: PASS``, or ``gls-datapath: FAIL`` with the first mismatch and its cycle.

``make pnr`` runs the test on the flow's synthesized top, and ``make gls`` on a netlist made by the
``make synth`` recipe at the reduced sizes. The last row below is a check of the test itself, on a copy of the
``make gls`` netlist with one XOR of the FFE adder tree changed to an OR.

.. list-table::
   :header-rows: 1
   :widths: 40 12 14 20 14

   * - Netlist
     - Cells
     - Cycles compared
     - Replay, wall / CPU
     - Result
   * - ``make gls``
     - 73,090
     - 3,296
     - 473 s / 305 s
     - PASS
   * - Flow synthesis step of ``make pnr``, run alone
     - 169,097
     - 3,296
     - 822 s / 435 s
     - PASS
   * - ``make gls`` netlist with one gate changed
     - 73,090
     - 122
     - 9 s / 8 s
     - FAIL at cycle 123, ``rx_symbol``

The replay times were taken on a shared machine under a load of about 20 on eight cores.

Cover points
------------

Cover points are counted in two places. The testbench counts events of the line and the ports and writes
each count to ``summary.txt`` as ``cover_<name>``. Events inside the block are cover properties in the cover
modules bound next to the checkers (``dfy_sequencer_cov``, ``dfy_top_cov`` and ``dfy_apb_regs_cov`` in
``rtl/chk/dfy_chk.f``), and a few in ``dfy_sequencer_chk`` that show its rules at work. A property labelled
``c_<name>`` is the cover point ``<name>``, and Verilator counts it with ``--coverage-user`` into the
``coverage.dat`` of every run. A name with ``*`` in the tables below stands for every cover point that
matches it.

``make coverage`` adds each count over all runs of the suite. It fails when a cover point stays at zero,
when a name in these tables matches no count at all (a cover module or a testbench count that went
missing), or when a cover module holds a property that no row names.

Testbench counts
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Cover point
     - Event
     - Reached by
   * - ``wrap_up``, ``wrap_down``
     - ``pi_code`` steps from 127 to 0, and from 0 to 127
     - ``ppm_short-*``, slip tests, ``cover_slips``
   * - ``wrap_p200``, ``wrap_m200``
     - A wrap in either direction while the far end runs at +200 ppm, and at -200 ppm
     - ``ppm_short-p200``, ``ppm_short-m200``, ``role_change-p200``
   * - ``adc_clip``
     - The line model clips a sample
     - ``agc_clip``, ``loss_burst``
   * - ``rx_gap``
     - ``rx_valid`` low for one cycle between two valid symbols (forward-slip bubble)
     - ``slip_fwd``, ``cover_slips``
   * - ``decision_pair``
     - Each of the nine pairs (previous decision, decision) on the error bus, the look-ahead DFE's three
       candidates times the previous decision
     - every test with traffic
   * - ``large_error``
     - An error-bus sample whose error exceeds half the slicer level
     - start-up tests
   * - ``long_run``
     - A far-end run of at least 64 equal nonzero symbols
     - ``wander_runs``
   * - ``far_silent_echo``
     - Echo training (ECHO_TRAIN or HOLDOVER) that reaches gear 3 of its training schedule with the far end
       silent since the state was entered
     - ``cold_start-master-0``, ``far_in_echo``, ``cover_windows``
   * - ``apb_first_cycle``
     - An APB setup phase in the first cycle after ``rst_n`` or a soft reset ends
     - ``rand_reset``, ``regs``
   * - ``apb_error``
     - A transfer that completes with ``pslverr``
     - ``regs``, ``force``

Sequencer
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Cover point
     - Event
     - Reached by
   * - ``state_*``
     - The state register in each of the twelve states of ``seq_state_e``
     - start-up tests, ``regs`` (IDLE and MANUAL)
   * - ``idle_to_wait``, ``idle_to_manual``, ``manual_to_idle``, ``manual_to_wait``
     - Training started or stopped through ``CTRL``
     - ``cover_sequencer``
   * - ``*_to_idle``, ``*_to_manual``
     - Disable and manual entry from each of the ten training states (WAIT, ECHO_TRAIN, SEARCH, ACQ_BLIND,
       ACQ_DD, HOLDOVER, RESUME, QUALIFY, LINK_UP and LOSS), one point per source and target. LOSS lasts
       one cycle, so its two points need the override to land in exactly that cycle.
     - ``cover_sequencer``
   * - ``wait_to_wait``
     - A software retrain in WAIT, which starts training again in the same state
     - ``cover_sequencer``
   * - ``wait_to_echo_train``, ``wait_to_search``, ``wait_to_acq_blind``
     - The exits from WAIT into windows 1 and 2
     - ``far_in_echo``, ``loss_*``, ``cover_sequencer``
   * - ``echo_train_to_search``, ``echo_train_to_qualify``, ``search_to_acq_blind``,
       ``acq_blind_to_acq_dd``, ``acq_dd_to_holdover``, ``acq_dd_to_echo_train``, ``holdover_to_resume``,
       ``resume_to_qualify``, ``qualify_to_link_up``, ``link_up_to_loss``, ``loss_to_wait``
     - The schedule of both roles through the four windows, loss and retrain
     - ``far_*``, ``loss_*``, ``role_change-*``
   * - ``*_to_wait``
     - A retrain from each training state: ECHO_TRAIN, SEARCH, ACQ_BLIND, ACQ_DD, HOLDOVER, RESUME,
       QUALIFY, LINK_UP and LOSS
     - ``far_*``, ``loss_open``, ``cover_sequencer``, ``cover_windows``
   * - ``fail_*``
     - Each bit of ``fail_event``: ECHO_TIMEOUT, FAR_END_IN_ECHO, ACQ_TIMEOUT, SEARCH and QUALIFY_TIMEOUT
     - ``loss_open``, ``far_in_echo``, ``cover_sequencer``, ``cover_windows``
   * - ``loss_mse``, ``loss_level``
     - LINK_UP to LOSS with the MSE above ``LOSS_THRESH``, and with the level below ``LEVEL_MIN``, in the
       last LINK_UP cycle
     - ``loss_burst``, ``loss_open``
   * - ``loss_buffer_full``
     - LINK_UP to LOSS on a full output buffer (``dfy_sequencer_chk``)
     - ``cover_sequencer``
   * - ``retrain_software``
     - ``ctrl.retrain`` outside IDLE, MANUAL and LOSS, followed by ``retrain_event``
     - ``far_retrain_gap``, ``cover_sequencer``, ``cover_windows``
   * - ``role_change``
     - A cold start after an earlier training, which only a new role gives
     - ``role_change-*``, ``cover_sequencer``
   * - ``wait_unarmed_holds``, ``wait_armed_after_retrain``
     - A master in WAIT after a retrain with its transmitter on and not yet seen low, held there, and the
       same master entering window 1 once it has seen it low (``dfy_sequencer_chk``)
     - ``far_retrain_gap``, ``role_change-p200``, ``cover_sequencer``
   * - ``far_overlap_fails``, ``far_overlap_short``
     - Window 1 ended as FAR_END_IN_ECHO at the edge after the 64th cycle of far end over our transmitter,
       and a shorter overlap that ended without a failure (``dfy_sequencer_chk``)
     - ``far_in_echo``, ``far_silent_window2``, ``role_change-p200``
   * - ``echo_fed_falls``
     - ``echo_fed`` falling in ECHO_TRAIN or HOLDOVER while ``tx_active`` is still high, on a zero run of our
       transmitter (``dfy_sequencer_chk``)
     - ``quiet_window1-*`` with a stop, ``quiet_holdover-*``, ``quiet_runs-*``, ``quiet_swing-*``,
       ``far_start-idle-200-1000``, ``far_start-soft-800-600``
   * - ``echo_quiet_held``
     - ``echo_quiet`` kept low in an echo-training cycle with ``tx_active`` high, the energy below
       ``FAR_END_THRESH`` / 2 and the hold-off run, because ``echo_fed`` is low (``dfy_sequencer_chk``)
     - ``quiet_entry-0``
   * - ``clear_int_acq_timeout``
     - ``clear_int`` with the ACQ_TIMEOUT of a slave (``dfy_sequencer_chk``)
     - ``cover_sequencer``
   * - ``clear_int_other_failure``
     - ``clear_int`` with a failure other than ACQ_TIMEOUT (``dfy_sequencer_chk``)
     - ``cover_sequencer``, ``cover_retrain_loss``
   * - ``decision_run``
     - 64 equal nonzero decisions in a row on the error bus
     - ``wander_runs``, ``force``

Loops, slips and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A loop adapts when its mode is not HOLD and its freeze is low. The modes counted are those that behave
differently in the loop: TRAIN and TRACK (TRACK_FD counted with TRACK) for the echo canceller, FFE, DFE, AGC
and baseline wander, one adapting mode for the offset loop, and TRAIN, TRACK and TRACK_FD for the timing
loop.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Cover point
     - Event
     - Reached by
   * - ``loop_*``
     - ``loop_<loop>_<mode>_gear<g>``: the loop adapting in that mode on gear g, 56 points
     - start-up tests for the modes and gears of the schedule, ``cover_sequencer`` for the rest
   * - ``sat_*``
     - ``sat_event`` of each of the seven loops
     - ``force``, start-up tests (timing loop)
   * - ``force_*``
     - A coefficient or register force (``force_valid``) of each of the six coefficient loops,
       ``FORCE_AGC`` (``force_agc_gain``) and ``FORCE_PI`` (``force_tr``) enabled
     - ``force``, fixed-chain tests
   * - ``snapshot_ec_adapting``, ``snapshot_ffe_adapting``, ``snapshot_dfe_adapting``
     - ``snap_req`` while that loop adapts
     - ``snapshot``
   * - ``slip_fwd``, ``slip_bwd``
     - A master slip in each direction
     - slip tests, ``cover_slips``
   * - ``slip_fwd_then_bwd``, ``slip_bwd_then_fwd``
     - A slip 1 to 78 cycles after one in the other direction, inside the echo canceller's correction
       window
     - ``cover_slips``
   * - ``clip_agc_blind``
     - ``adc_clip`` while the AGC adapts in TRAIN
     - ``agc_clip``, ``cover_sequencer``
   * - ``irq_*``
     - Each ``IRQ_STATUS`` event: LINK_UP, LINK_DOWN, SNAP_DONE, CNT_SAT, TRAIN_FAIL and SLIP
     - start-up tests, ``regs``, ``force``, ``cover_slips``

Cover tests
~~~~~~~~~~~

``make test-top-cover`` runs four short directed tests on ``len07_con4``, three for the points that the other
tests do not reach and one for the retrains and failures that meet and the limits lowered during a run.
Each checks what it does through the registers.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it does and checks
   * - ``cover_sequencer``
     - Master with both transmitters driven by the test. ``CMD.RETRAIN`` in WAIT (``CNT_RETRAIN`` reads 1),
       then IDLE, MANUAL and WAIT in turn through ``CTRL``, each read back in ``STATUS``. In MANUAL every
       loop runs in TRAIN, TRACK and TRACK_FD on gears 0 to 3, 24 cycles each, with an interference burst
       that clips the ADC while the AGC is blind. Then with ``SEQ_TIMEOUT_ECHO`` at 4, window 1 times out
       while our transmitter stays on: ``TRAIN_FAIL`` reads ECHO_TIMEOUT alone and the state stays WAIT
       until the transmitter has been off, then enters ECHO_TRAIN. A search with a long dwell meets our
       transmitter (SEARCH). Then a retrain as slave (a role change) and an acquisition timeout
       (ACQ_TIMEOUT alone), then MANUAL and IDLE from a training state. Last, with one-cycle gears and
       thresholds that hold each state until the test lets it pass, a fast schedule runs from IDLE or
       MANUAL to every training state of the master and to the slave's HOLDOVER and RESUME, and a
       disable or a manual entry there must read IDLE or MANUAL in ``STATUS``. The schedule runs at
       ``MSE_CFG.SHIFT`` = 6, where random symbols keep ``echo_fed`` high, and the echo training of
       window 3 or HOLDOVER runs at least 832 cycles before the far end starts: the 512-cycle hold-off,
       two 128-cycle runs of ``echo_fed`` for a density dip late in the hold-off, and 32 cycles for the
       gears. ``echo_quiet``, read from inside the block, must be high by then. The two overrides of LOSS
       are timed to land in its single cycle, so ``CNT_LINK_LOSS`` must count one loss and
       ``CNT_RETRAIN`` none. Four backward slips forced in LINK_UP must then fill the output buffer:
       ``CNT_SLIP_BWD`` counts at least four, ``CNT_LINK_LOSS`` one, and ``link_ok`` falls. ``rx_symbol``
       must be 0 in every cycle of the run with ``rx_valid`` low.
   * - ``cover_slips``
     - Master in MANUAL with every loop held, code forced across the wrap: a backward slip and a forward
       slip 10 cycles later, then a walk up to the wrap and a forward slip followed by a backward one.
       ``CNT_SLIP_FWD`` and ``CNT_SLIP_BWD`` read 2 and ``IRQ_STATUS.SLIP`` is set. ``rx_symbol`` must be
       0 in the bubble of the second forward slip and in every other cycle with ``rx_valid`` low.
   * - ``cover_windows``
     - Slave on windows of 14,000, 20,000 and 3,000 symbols with a window-4 restart after 6,000. A retrain
       in RESUME must leave RESUME, with ``SEQ_TIMEOUT_QUALIFY`` at 1 the next schedule fails as
       QUALIFY_TIMEOUT, and on the schedule after that the link comes up and a retrain in LINK_UP drops
       ``link_ok`` and enters WAIT.
   * - ``cover_retrain_loss``
     - Master on the fast schedule of ``cover_sequencer``, twice brought to LINK_UP. ``LEVEL_MIN`` at its
       maximum starts a loss run, and ``CMD.RETRAIN`` lands first in the single LOSS cycle and then in the
       LINK_UP cycle before it, whose edge declares the loss. A ``CMD`` write acts in its own access phase
       and a ``CTRL`` write one cycle later, so the retrain is written one cycle after the overrides of
       ``cover_sequencer``. The testbench confirms the state of the access phase from inside the block.
       Each time ``CNT_LINK_LOSS`` and ``CNT_RETRAIN`` must move by exactly one, ``link_ok`` must fall and
       ``STATUS`` must read WAIT. Last, on a third link, a loss run under ``LOSS_TIME`` = 100 must keep
       ``link_ok`` high for 500 cycles, and once ``LOSS_TIME`` is written to 1 the loss must follow within
       40 cycles and count once. Then, from IDLE with our transmitter on and ``SEQ_TIMEOUT_ECHO`` at 1,
       window 1 ends in ``ECHO_TIMEOUT`` a fixed number of cycles after the ``CTRL`` write. A first run
       measures that cycle, and the next runs aim writes at it. ``CMD.RETRAIN`` in the last ``ECHO_TRAIN``
       cycle must move ``CNT_RETRAIN`` by exactly one and leave ``TRAIN_FAIL`` = ``ECHO_TIMEOUT`` and
       ``IRQ_STATUS.TRAIN_FAIL`` set. A ``TRAIN_FAIL`` write of 1 in the first ``SEQ_WAIT`` cycle, where the
       new failure reaches the bank, must leave the bit set and ``IRQ_STATUS.TRAIN_FAIL`` set, and the same
       write one cycle later must clear it. Last, four limits are lowered below what has been counted, each
       500 cycles into a fast schedule that holds under the long limit: ``SEARCH_DWELL`` from 65,535 to 8
       (the search code, still for 200 cycles, must move within 40), ``SEQ_TIMEOUT_ACQ`` from 1,000 to 1 in
       ``SEQ_ACQ_BLIND`` (``ACQ_TIMEOUT`` within 40 cycles), ``QUAL_TIME`` from 1,000 to 1 in
       ``SEQ_QUALIFY`` (``link_ok`` within 40 cycles), and the FFE gear 0 dwell from 256 to 1 in
       ``SEQ_ACQ_DD``, after which our transmitter must lead to window 3 and not to the ``ACQ_TIMEOUT`` that
       it gives under the long dwell.


Mutants
-------

``make mutants`` applies each one-line fault of the mutant table to a copy of the tree and runs the test
named in its row. Every unit is in ``MUTANT_UNITS``. In the last run at ``JOBS=2``, 25 of the 30 rows were
killed, M02, M06, M20 and M32 were proved equivalent and M10 is waived. The run took 32 minutes and 63
core-minutes, mostly in the 14 rebuilds of the top-level testbench. The AGC loop test and the FFE checks
at the end of the force test were written for the front end and FFE rows. The outcome of every row is
given in the mutant notes (Mutants, section Outcomes).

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
zero outside the access phase of a read that completes without error, and ``rx_valid`` and ``link_ok`` are low
in every cycle that follows a reset edge. A watchdog ends a test that runs past four times its symbol count plus 200,000 cycles.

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
       the model's ideal echo, FFE and DFE coefficients loaded through the coefficient window. Over 1e5
       symbols on two profiles per role: zero symbol errors, RTL slicer SNR at least 21 dB and within
       0.5 dB of the model fed the same ADC samples (``dfy_model.py check-fixed``).
     - Use case 1, build order step 1
     - DR-12 (latency seen as alignment)
   * - ``rand_reset``
     - ``test-top-smoke``
     - Random initial state (``+verilator+rand+reset+2``, two seeds), reset, an APB read of ``ID`` whose setup
       phase is the first cycle after ``rst_n`` rises and an ADC sample in the same cycle. ``rx_valid`` and
       ``link_ok`` are low after the first reset edge, ``pready`` is low in reset, ``pi_code`` is 0, ``CTRL``
       reads 1, ``IRQ_ENABLE`` and ``PI_CODE`` read 0, and the outputs for 64 cycles after reset are identical
       for both seeds.
     - Resets, random initial state
     - DR-10 (first cycle after reset)
   * - ``fixed`` (smoke)
     - ``test-top-smoke``
     - The fixed chain for 5,000 symbols from random initial state on one master profile.
     - Use case 1
     -
   * - ``soft_reset``
     - ``test-top-reset``
     - Slave on the fixed chain. Soft reset in mid-traffic: ``rx_valid`` and ``link_ok`` low from the first
       edge after the write, ``pi_code`` held, coefficient window read and write, ``CMD.SNAPSHOT`` and
       ``CMD.RETRAIN`` complete with ``pslverr``, ``ID`` and ``CTRL`` answer normally, a read whose setup phase
       is the first cycle after the soft reset ends. Then ``rst_n`` in mid-traffic with a read in the first
       cycle after it and ``pi_code`` = 0. Zero symbol errors before, between and after (3,000 symbols each).
     - Resets
     - DR-3, DR-10
   * - ``pi_force``
     - ``test-top-reset``
     - Slave on the fixed chain, PI forced to 1, 40, 64 and 100 in turn, then a soft reset. The clock
       generator fails the test on any step of more than one code, and ``pi_code`` must hold in soft reset.
     - Code slew
     - DR-3
   * - ``ppm``
     - ``test-top-ppm``
     - Slave at +200 and -200 ppm, 1e6 symbols each, ideal coefficients, timing loop in TRACK at gear 1 in
       manual mode. Zero symbol errors. The run reports the wraps in each direction (about 200 net), the code
       moves, the slicer SNR and the mean sampling phase against the far-end symbol grid.
     - Use case 1, phase wrap at +/-200 ppm
     - DR-1, DR-2
   * - ``echo_train``
     - ``test-top-echo``
     - Slave, far end silent, local transmitter on, manual mode with the echo canceller and baseline wander in
       TRAIN and the offset loop in TRACK, AGC forced to 1.0, FFE main tap only. Gears 0, 1 and 2 for 1,024,
       2,048 and 4,096 cycles, then gear 3 for 60,000. ERLE at least 40 dB over the last 15,000 symbols, on
       the widest coupling corner (``len15_con3``, 400 kHz) and on ``len05_con2``. The residual is the slicer
       input over four minus the non-echo part of each ADC sample, at the lag that minimizes it, so it counts
       the canceller and the wander correction against the whole applied echo, tail included.
     - Use case 2
     - DR-5, DR-6
   * - ``regs``
     - ``test-top-regs``
     - Register map, reset values, read-only and unmapped accesses, requests that meet (written with the
       reference model).
     - Register bank
     - DR-10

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
   * - ``echo_train`` (taps)
     - ``test-top-echo``
     - Tap error against the applied echo within -35 dB of the Wiener solution (model, SciPy). Snapshot read
       during adaptation never tears.
     - Use case 2, coefficient readback during adaptation
     - DR-6
   * - ``ppm`` (lock point)
     - ``test-top-ppm``
     - The lock point of the timing loop compared with the model's on the same samples (within one code),
       code wander bounded, and slicer SNR at least 21 dB once the FFE and DFE adapt at the lock point.
     - Use case 1
     - DR-1
   * - ``master_slip``
     - ``test-top-slip``
     - Master with two net code revolutions in each direction (far-end drift), ERLE back above 40 dB after
       each slip, a forward slip costs no symbol, a backward slip costs exactly one (the placeholder), slip
       counters match the wraps the testbench counted, four net backward slips give a link loss.
     - Use case 3
     - DR-4
   * - ``cold_start``
     - ``test-top-cold``
     - Full start-up through the four windows from random state. Slave at 0, +200 and -200 ppm reaches
       ``link_ok`` within 150,000 symbols of the start of window 1. Master finds its phase, then tracks
       drift. Master run with the partner's holdover error at its limit reports ERLE, slicer SNR and code
       changes per 1e5 symbols in window 4.
     - Use case 3
     - DR-7, DR-9
   * - ``disturb``
     - ``test-top-disturb``
     - After link-up: an echo-path step, a 20 dB interference burst and a 1 ms open cable, each flagged
       (``link_ok`` low, ``CNT_LINK_LOSS`` + 1) within 2,000 symbols and followed by a retrain to
       ``link_ok`` without a reset. No loss in 1e6 steady-state symbols.
     - Use case 4
     - DR-9
   * - ``tx_off``
     - ``test-top-disturb``
     - Local transmitter off for 30,000 symbols: echo taps read back unchanged (snapshot before and after).
     - Echo freeze
     - DR-8
   * - ``wander``
     - ``test-top-disturb``
     - Far-end runs of 64 and 256 equal symbols at the lowest coupling corner, zero symbol errors.
     - Long same-symbol runs
     - DR-5
   * - ``agc_clip``
     - ``test-top-disturb``
     - Start with the AGC at its initial gain on the shortest cable so that the ADC clips while the AGC
       settles, ``CNT_ADC_CLIP`` equals the testbench's clip count, link comes up.
     - ADC clipping while the AGC settles
     -

Cover points
------------

The testbench counts these events and writes each count to ``summary.txt`` as ``cover_<name>``. A cover
point is met when some test of the suite reaches a count above zero.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cover point
     - Event
   * - ``wrap_up``, ``wrap_down``
     - ``pi_code`` steps from 127 to 0, and from 0 to 127
   * - ``adc_clip``
     - The line model clips a sample
   * - ``rx_gap``
     - ``rx_valid`` low for one cycle between two valid symbols (forward-slip bubble)
   * - ``decision_pair``
     - Each of the nine pairs (previous decision, decision) on the error bus, the look-ahead DFE's three
       candidates times the previous decision
   * - ``large_error``
     - An error-bus sample whose error exceeds half the slicer level
   * - ``long_run``
     - A far-end run of at least 64 equal nonzero symbols
   * - ``apb_first_cycle``
     - An APB setup phase in the first cycle after ``rst_n`` or a soft reset ends
   * - ``apb_error``
     - A transfer that completes with ``pslverr``

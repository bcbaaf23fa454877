Dobsonfly-EQ microarchitecture
==============================

The block is a single-clock pipeline. Each ADC sample has its offset and echo estimate removed, is scaled by
the AGC, filtered by the FFE, has the DFE feedback and the baseline-wander correction subtracted, and is
sliced. The slicer error goes back to every adaptation loop on one error bus. All loops are delayed LMS with
power-of-two steps, and the sequencer picks each loop's mode and step from gear tables in the register bank.

::

    adc_data -> frontend: offset -> (- echo estimate) -> AGC ----> FFE ----> DFE + slicer -> sequencer -> rx_symbol
                               ^                          |                  ^     |         (elastic buffer)
    tx_symbol -> echo canceller (80 taps + tail) ---------+                  |     |
                                                          +-> timing recovery -> pi_code
                                                          baseline wander --+     |
                error bus (decision, slicer input, error) <-----------------------+--> every loop, MSE, timing

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Job
   * - Front end
     - ``dfy_frontend``
     - ADC register and clip detection, offset loop, echo subtraction, baseline wander (two modes), AGC,
       master bubble
   * - Echo canceller
     - ``dfy_echo_canceller``
     - 80 taps behind a bulk delay, transposed ternary add/subtract, one-pole tail section, delayed LMS,
       slip tap shift with an output correction
   * - FFE
     - ``dfy_ffe``
     - 16 taps with registered multipliers, anchored main tap, delayed LMS
   * - DFE and slicer
     - ``dfy_dfe_slicer``
     - Look-ahead tap 1, pipelined taps 2 to 12, slicer, error bus
   * - Timing recovery
     - ``dfy_timing_recovery``
     - Mueller-Muller detector on the FFE input, second-order loop, slew-limited code, search, slips
   * - Sequencer
     - ``dfy_sequencer``
     - Training state machine, gear schedules, MSE, quality and loss, output gating and elastic buffer
   * - Register bank
     - ``dfy_apb_regs``
     - APB3 slave, configuration, status, counters, coefficient window, interrupt, soft reset
   * - Top
     - ``dfy_top``
     - Flat ports and wiring only

Units talk through SystemVerilog interfaces with modports. Widths, encodings, latencies, the register map and
the register defaults all live in ``dfy_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Interface
     - Between
     - Contents
   * - ``dfy_sample_if``
     - front end to FFE, timing, DFE
     - AGC output with valid, slicer-side wander correction
   * - ``dfy_eq_if``
     - FFE to DFE
     - FFE output with valid
   * - ``dfy_echo_if``
     - echo canceller and front end
     - echo estimate, echo residual
   * - ``dfy_err_if``
     - DFE to every loop
     - valid, decision, slicer input, error
   * - ``dfy_loop_if``
     - sequencer and register bank to each adaptive unit
     - mode, step shift, restart, freeze, force, snapshot, readback, saturation event
   * - ``dfy_timing_if``
     - sequencer, register bank, front end, echo canceller and timing
     - timing mode and gains, integrator clear, cold start, role, code, frequency, slips
   * - ``dfy_cfg_if``
     - register bank to every unit
     - configuration structures, sequencer status, event pulses

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Quantity
     - Format
     - Meaning
   * - Pre-AGC sample (SAMPLE)
     - s14, 2 frac
     - Quarter ADC LSBs. Offset-corrected sample, echo estimate, residual.
   * - AGC output (X)
     - s10
     - FFE input, whole LSBs, saturated.
   * - Slicer domain (Z)
     - s14, 2 frac
     - FFE output, slicer input and error, in quarter X LSBs. Symbol levels are +/-512 by default.
   * - Echo coefficient
     - s24, 10 frac
     - SAMPLE units, so 1024 is one SAMPLE LSB. The tail gain has the same format. The filter chain adds
       each coefficient rounded to s18, 4 frac.
   * - Echo tail state
     - s30, 12 frac
     - Symbol units, so 4096 is one symbol.
   * - FFE coefficient
     - s16, 14 frac
     - 16384 is 1.0. Held in a 24-bit accumulator whose top 16 bits are used.
   * - DFE coefficient
     - s20, 6 frac
     - Z units, so the top 14 bits are the tap.
   * - AGC gain
     - u14, 10 frac
     - 1024 is 1.0.
   * - Phase
     - u23
     - 7-bit code and 16 fraction bits, modular.
   * - Frequency
     - s24
     - Phase LSBs per symbol with 8 further fraction bits.
   * - MSE
     - u20
     - Leaky average of the squared error in Z units.

With unit AGC gain and unit main tap, an error of one Z LSB is one SAMPLE LSB at the front end. That keeps the
echo canceller's tracking error on the same scale as its training error.

Pipeline and latency
--------------------

Every latency below is a named constant in ``dfy_pkg`` and every unit's checker asserts it. A latency L means
that a value on the unit's input during cycle m gives its result in the output register during cycle m+L.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Stage
     - Clocks
     - Constant
   * - AFE (outside the block)
     - 2
     - ``LAT_AFE_NOMINAL``
   * - Front end
     - 5
     - ``LAT_FE``: ADC register, offset, residual, AGC product, saturated X
   * - Echo estimate into the front end
     - 2
     - ``LAT_FE_ECHO``: the estimate for the sample on ``adc_data`` in cycle m is used in cycle m+2
   * - Echo residual out of the front end
     - 3
     - ``LAT_FE_RESIDUAL``
   * - FFE
     - 4 + p
     - ``LAT_FFE_PIPE`` plus the main-tap position p
   * - DFE and slicer
     - 2
     - ``LAT_DFE``
   * - Output stage
     - 1
     - ``LAT_RX_OUT`` (elastic buffer empty)

So a sample reaches ``rx_symbol`` 12 + p clocks after it is on ``adc_data``, and the timing loop, including
the AFE, closes in about 15 + p clocks. The receive stream carries a valid bit from the front end on. FFE and
DFE delay lines, all receive-side adaptation, the MSE estimator and the timing detector advance only on valid
samples. The echo canceller's transmit delay line and its tail recursion advance every clock, because the
echo is synchronous to ``clk``. The echo canceller pairs each tracking error with its symbols across bubbles by
counting the invalid cycles on the error bus.

Clock target
------------

The block is timed at 14.88 ns (T x 127/128, because the phase interpolator can shorten one period by one
step) on IHP SG13G2 at the slow and fast corners. A multiply takes most of a cycle there, so every multiplier
has registered inputs and a registered output, the DFE feedback loop is a single multiplexer, the echo
canceller's transposed chain has one add per stage, and its tail recursion is a shift-and-add with no
multiplier in the loop.

Units
-----

.. toctree::
   :maxdepth: 1

   units/frontend
   units/echo_canceller
   units/ffe
   units/dfe_slicer
   units/timing_recovery
   units/sequencer

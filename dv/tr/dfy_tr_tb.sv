// Timing recovery unit testbench with a behavioural far end, AFE and equalizer
module dfy_tr_tb;
  import dfy_pkg::*;

  // Channel: gamma pulse t^4 exp(-t/0.3 UI), peak 128 X
  localparam real PulseOrder = 4.0;
  localparam real PulseTau = 0.3;
  localparam real PulsePeak = 128.0;
  localparam int PulseSpan = 10;
  localparam real NoiseRms = 4.0;

  localparam int unsigned MainPos = 3;
  localparam int unsigned FeLat = LAT_AFE_NOMINAL + LAT_FE;
  localparam int unsigned AlignLat = LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned RingSize = 64;
  localparam int unsigned SymbolRing = 256;
  localparam int unsigned DecisionHist = 16;
  localparam real Steps = real'(PI_STEPS);
  localparam real FreqScale = real'(64'd1 << (PHASE_FRAC_W + FREQ_FRAC_W));
  localparam real CodesPerPpm = 1.0e-6 * real'(PI_STEPS);
  localparam int Block = 5000;
  localparam int DuplexSymbols = 100000;
  localparam real FreezeLevel = 2.0;
  localparam int FreezeDwell = 2000;
  localparam int FreezeCycles = 20000;
  localparam int EntryFreezeCycles = 5000;
  localparam logic [PI_W-1:0] CodeMax = PI_W'(PI_STEPS - 1);

  // Gears used by the tests (kp_shift, ki_shift), fast to slow
  localparam int GearKp[4] = '{6, 8, 10, 12};
  localparam int GearKi[4] = '{13, 16, 20, 24};
  localparam int GearDwell[4] = '{2048, 4096, 4096, 0};

  logic clk;
  logic rst_n;
  logic dsp_rst_n;

  dfy_sample_if sample_bus ();
  dfy_err_if err_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  dfy_timing_recovery dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .dsp_rst_n(dsp_rst_n),
      .sample   (sample_bus.tr),
      .err      (err_bus.sink),
      .timing   (timing_bus.tr),
      .cfg      (cfg_bus.tr_unit)
  );

  initial clk = 1'b0;
  always #7.5 clk = ~clk;

  // Far end and channel state
  real far_period;
  real far_phase;
  real noise_rms;
  real lock_offset;
  longint cycle;
  longint unwrapped;
  logic [PI_W-1:0] code_seen;
  int unsigned symbol_seed;
  int unsigned noise_seed;
  logic signed [1:0] symbol_ring[SymbolRing];
  longint symbol_next;
  logic [15:0] dsp_hist;
  logic [3:0] rst_hist;
  logic [3:0] soft_hist;

  logic fe_valid_ring[RingSize];
  logic signed [X_W-1:0] fe_data_ring[RingSize];
  sym_t fe_decision_ring[RingSize];
  logic err_valid_ring[RingSize];
  sym_t err_decision_ring[RingSize];
  sym_t decision_hist[DecisionHist];

  // Measurements
  logic stats_on;
  longint stat_count;
  real stat_sum;
  real stat_peak;
  real block_sum;
  longint block_count;
  real block_worst;
  longint wraps;
  longint slips_fwd;
  longint slips_bwd;
  longint code_changes;
  longint code_ups;
  longint code_downs;
  longint step_errors;
  longint hold_errors;
  longint slip_errors;
  longint done_pulses;
  longint sat_events;
  longint sat_after_pull_in;

  // Model
  function automatic real pulse(input real u);
    real scale;
    if (u <= 0.0 || u > real'(PulseSpan)) return 0.0;
    scale = PulsePeak / ((PulseOrder ** PulseOrder) * $exp(-PulseOrder));
    return scale * ((u / PulseTau) ** PulseOrder) * $exp(-u / PulseTau);
  endfunction

  // Mean MM error for a cursor offset u (UI after the symbol start), PAM3 power 2/3
  function automatic real model_scurve(input real u);
    return (2.0 / 3.0) * (pulse(u + 1.0) - pulse(u - 1.0));
  endfunction

  function automatic real model_energy(input real u);
    real sum;
    sum = 0.0;
    for (int m = -2; m <= PulseSpan; m++) sum += pulse(u + real'(m)) ** 2;
    return (2.0 / 3.0) * sum;
  endfunction

  function automatic real model_lock_offset();
    real low;
    real high;
    real middle;
    low  = PulseOrder * PulseTau - 0.25;
    high = PulseOrder * PulseTau + 0.5;
    for (int k = 0; k < 60; k++) begin
      middle = 0.5 * (low + high);
      if (model_scurve(middle) > 0.0) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function automatic real wrap_unit(input real value);
    return value - $floor(value + 0.5);
  endfunction

  // Lock code at 0 ppm: the code whose sampling instant sits lock_offset after a symbol
  function automatic real model_lock_code();
    real code;
    code = (far_phase + lock_offset) * Steps;
    return code - Steps * $floor(code / Steps);
  endfunction

  function automatic real model_freq();
    return Steps * (far_period - 1.0) * FreqScale;
  endfunction

  // Random sources
  function automatic int unsigned xorshift(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'(xorshift(noise_seed)) + 1.0) / 4294967297.0;
    u2 = real'(xorshift(noise_seed)) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int symbol_at(input longint index);
    int unsigned draw;
    if (index < 0) return 0;
    while (symbol_next <= index) begin
      draw = xorshift(symbol_seed) % 3;
      symbol_ring[symbol_next%SymbolRing] = 2'(signed'(draw) - 1);
      symbol_next++;
    end
    return int'(symbol_ring[index%SymbolRing]);
  endfunction

  function automatic sym_t to_sym(input int value);
    if (value > 0) return SYM_POS;
    if (value < 0) return SYM_NEG;
    return SYM_ZERO;
  endfunction

  function automatic int circular_step(input logic [PI_W-1:0] now, input logic [PI_W-1:0] previous);
    logic [PI_W-1:0] delta;
    delta = now - previous;
    if (delta == '0) return 0;
    if (delta <= PI_W'(PI_STEPS / 2)) return int'(delta);
    return int'(delta) - PI_STEPS;
  endfunction

  // Far end, AFE and FE: sample taken in cycle t at the instant the code gives,
  // on the FE output during cycle t + FeLat. Equalizer: ideal decisions on the
  // error bus LAT_FFE_PIPE + LAT_DFE cycles later, main_pos valid samples back.
  always @(posedge clk) begin : channel
    longint t;
    real instant;
    real signal;
    real offset;
    longint first;
    longint index;
    int value;
    int symbol;
    logic bubble;
    int unsigned slot;
    int unsigned next_slot;

    t = cycle;
    dsp_hist = {dsp_hist[14:0], dsp_rst_n};
    unwrapped += longint'(circular_step(timing_bus.pi_code, code_seen));
    code_seen = timing_bus.pi_code;

    if (timing_bus.role_master) instant = real'(t) + real'(timing_bus.pi_code) / Steps;
    else instant = real'(t) + real'(unwrapped) / Steps;

    first  = longint'($floor((instant - far_phase) / far_period)) - PulseSpan;
    signal = 0.0;
    for (longint j = first; j <= first + PulseSpan + 1; j++) begin
      signal += real'(symbol_at(j)) * pulse(instant - far_phase - real'(j) * far_period);
    end
    signal += noise_rms * gaussian();
    value = int'($floor(signal + 0.5));
    if (value > 511) value = 511;
    if (value < -512) value = -512;

    index = longint'($floor((instant - far_phase - lock_offset) / far_period + 0.5));
    symbol = symbol_at(index);
    offset = (instant - far_phase - real'(index) * far_period - lock_offset) * Steps;
    bubble = timing_bus.role_master && timing_bus.slip_fwd;

    slot = int'((t + FeLat) % RingSize);
    fe_valid_ring[slot] = !bubble;
    fe_data_ring[slot] = X_W'(value);
    fe_decision_ring[slot] = to_sym(symbol);

    if (stats_on && !bubble) begin
      stat_count++;
      stat_sum += offset;
      if ((offset > stat_peak) || (-offset > stat_peak))
        stat_peak = (offset > 0.0) ? offset : -offset;
      block_sum += offset;
      block_count++;
      if (block_count == Block) begin
        if ((block_sum > block_worst * Block) || (-block_sum > block_worst * Block))
          block_worst = ((block_sum > 0.0) ? block_sum : -block_sum) / real'(Block);
        block_sum   = 0.0;
        block_count = 0;
      end
    end

    // FE output for cycle t + 1
    next_slot = int'((t + 1) % RingSize);
    if (fe_valid_ring[next_slot] && (&dsp_hist[4:0])) begin
      sample_bus.valid <= 1'b1;
      sample_bus.data  <= fe_data_ring[next_slot];
      for (int k = DecisionHist - 1; k > 0; k--) decision_hist[k] = decision_hist[k-1];
      decision_hist[0] = fe_decision_ring[next_slot];
      err_valid_ring[(t+1+AlignLat)%RingSize] = 1'b1;
      err_decision_ring[(t+1+AlignLat)%RingSize] = decision_hist[MainPos];
    end else begin
      sample_bus.valid <= 1'b0;
      sample_bus.data  <= fe_data_ring[next_slot];
      err_valid_ring[(t+1+AlignLat)%RingSize] = 1'b0;
      err_decision_ring[(t+1+AlignLat)%RingSize] = SYM_ZERO;
    end
    fe_valid_ring[next_slot] = 1'b0;

    // Error bus for cycle t + 1
    err_bus.valid <= err_valid_ring[next_slot] && (&dsp_hist[5:0]);
    err_bus.decision <= err_decision_ring[next_slot];
    err_valid_ring[next_slot] = 1'b0;

    cycle <= cycle + 1;
  end

  // Monitors: slew, soft-reset hold and slips, from the outside
  always @(posedge clk) begin : monitor
    logic [PI_W-1:0] previous;
    int step;
    rst_hist = {rst_hist[2:0], rst_n};
    soft_hist = {soft_hist[2:0], dsp_rst_n};
    step = circular_step(timing_bus.pi_code, previous);
    if (rst_hist[1]) begin
      if (step > 1 || step < -1) begin
        step_errors++;
        $display("[%0d] pi_code step %0d -> %0d", cycle, previous, timing_bus.pi_code);
      end
      if (!soft_hist[1] && step != 0) hold_errors++;
      if (step != 0) code_changes++;
      if (step > 0) code_ups++;
      if (step < 0) code_downs++;
      if ((previous == CodeMax) && (timing_bus.pi_code == '0)) wraps++;
      if ((previous == '0) && (timing_bus.pi_code == CodeMax)) wraps++;
    end
    if (timing_bus.slip_fwd) begin
      slips_fwd++;
      if (!((previous == CodeMax) && (timing_bus.pi_code == '0) && timing_bus.role_master))
        slip_errors++;
    end
    if (timing_bus.slip_bwd) begin
      slips_bwd++;
      if (!((previous == '0) && (timing_bus.pi_code == CodeMax) && timing_bus.role_master))
        slip_errors++;
    end
    if (timing_bus.search_done) done_pulses++;
    if (timing_bus.sat_event && rst_hist[1]) begin
      sat_events++;
      if (timing_bus.kp_shift != SHIFT_W'(GearKp[0])) sat_after_pull_in++;
    end
    previous = timing_bus.pi_code;
  end

  task automatic fail(input string reason);
    $display("TEST tr FAIL: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_gear(input int index);
    timing_bus.kp_shift <= SHIFT_W'(GearKp[index]);
    timing_bus.ki_shift <= SHIFT_W'(GearKi[index]);
  endtask

  task automatic set_far_end(input real ppm, input real phase);
    far_period = 1.0 / (1.0 + ppm * 1.0e-6);
    far_phase  = phase;
  endtask

  // New far-end frequency without a phase jump at the current cycle
  task automatic retune_far_end(input real ppm);
    real symbols;
    symbols = (real'(cycle) - far_phase) / far_period;
    far_period = 1.0 / (1.0 + ppm * 1.0e-6);
    far_phase = real'(cycle) - symbols * far_period;
  endtask

  task automatic block_reset();
    rst_n     <= 1'b0;
    dsp_rst_n <= 1'b0;
    wait_cycles(4);
    rst_n     <= 1'b1;
    dsp_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic soft_reset(input int length);
    dsp_rst_n <= 1'b0;
    wait_cycles(length);
    dsp_rst_n <= 1'b1;
  endtask

  task automatic pulse_clear(input logic cold);
    if (cold) timing_bus.cold_start <= 1'b1;
    else timing_bus.clear_int <= 1'b1;
    @(posedge clk);
    timing_bus.cold_start <= 1'b0;
    timing_bus.clear_int  <= 1'b0;
  endtask

  task automatic stats_start();
    stat_count = 0;
    stat_sum = 0.0;
    stat_peak = 0.0;
    block_sum = 0.0;
    block_count = 0;
    block_worst = 0.0;
    stats_on = 1'b1;
  endtask

  // Gear schedule as the sequencer runs it
  task automatic acquire(input int settle);
    for (int index = 0; index < 3; index++) begin
      set_gear(index);
      wait_cycles(GearDwell[index]);
    end
    set_gear(3);
    wait_cycles(settle);
  endtask

  task automatic force_code(input logic [PI_W-1:0] code, input int hold);
    int waited;
    cfg_bus.tr.force_code <= code;
    cfg_bus.tr.force_en   <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((timing_bus.pi_code != code) && (waited < 200));
    if (timing_bus.pi_code != code) fail($sformatf("force to %0d not reached", code));
    wait_cycles(hold);
    if (timing_bus.pi_code != code) fail($sformatf("force to %0d not held", code));
  endtask

  // Detector S-curve at 0 ppm with the loop open: one point every 4 codes
  task automatic test_scurve();
    real measured[PI_STEPS/4];
    real predicted[PI_STEPS/4];
    real expected_code;
    real crossing;
    real best_distance;
    real sum;
    real square;
    real deviation;
    real tolerance;
    int count;
    int points;

    $display("-- detector S-curve");
    set_far_end(0.0, 0.3);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    expected_code = model_lock_code();
    points = PI_STEPS / 4;
    for (int point = 0; point < points; point++) begin
      force_code(PI_W'(4 * point), FeLat + AlignLat + MainPos + 8);
      sum = 0.0;
      square = 0.0;
      count = 0;
      while (count < 3000) begin
        @(posedge clk);
        if (dut.det_valid) begin
          sum += real'(dut.det_error);
          square += real'(dut.det_error) ** 2;
          count++;
        end
      end
      measured[point] = sum / real'(count);
      deviation = $sqrt(square / real'(count) - measured[point] ** 2);
      predicted[point] =
          model_scurve(lock_offset + wrap_unit((real'(4 * point) - expected_code) / Steps));
      tolerance = 1.0 + 4.0 * deviation / $sqrt(real'(count));
      $display("  code %3d  mean error %8.2f  model %8.2f", 4 * point, measured[point],
               predicted[point]);
      if ((measured[point] - predicted[point] > tolerance) ||
          (predicted[point] - measured[point] > tolerance))
        fail($sformatf(
             "S-curve at code %0d: %0.2f, model %0.2f", 4 * point, measured[point], predicted[point]
             ));
    end
    cfg_bus.tr.force_en <= 1'b0;

    // Falling zero crossing nearest to the model lock code
    best_distance = Steps;
    crossing = -1.0;
    for (int point = 0; point < points; point++) begin
      int  next_point;
      real here;
      real distance;
      next_point = (point + 1) % points;
      if (measured[point] > 0.0 && measured[next_point] <= 0.0) begin
        here = real'(4 * point) + 4.0 * measured[point] / (measured[point] - measured[next_point]);
        distance = wrap_unit((here - expected_code) / Steps) * Steps;
        if (distance < 0.0) distance = -distance;
        if (distance < best_distance) begin
          best_distance = distance;
          crossing = here;
        end
      end
    end
    $display("  zero crossing at code %0.2f, model %0.2f", crossing, expected_code);
    if (best_distance > 1.5)
      fail($sformatf("S-curve zero at %0.2f, model %0.2f", crossing, expected_code));
  endtask

  // Slave pull-in, lock and wraps at a far-end offset
  task automatic test_slave(input real ppm, input int track_cycles);
    real mean_freq;
    longint samples;
    longint wraps_before;
    longint expected_wraps;

    $display("-- slave at %0.0f ppm", ppm);
    set_far_end(ppm, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(4096);

    stats_start();
    wraps_before = wraps;
    mean_freq = 0.0;
    samples = 0;
    for (int k = 0; k < track_cycles; k++) begin
      @(posedge clk);
      if (k >= track_cycles - 100000) begin
        mean_freq += real'(timing_bus.freq);
        samples++;
      end
    end
    stats_on = 1'b0;
    mean_freq = mean_freq / real'(samples);
    expected_wraps = longint'(real'(track_cycles) * (ppm < 0 ? -ppm : ppm) * 1.0e-6);
    $display("  phase error mean %0.2f codes, peak %0.2f codes over %0d samples",
             stat_sum / real'(stat_count), stat_peak, stat_count);
    $display("  freq %0.1f LSB, model %0.1f LSB; wraps %0d, model about %0d", mean_freq,
             model_freq(), wraps - wraps_before, expected_wraps);
    if (stat_peak > 8.0)
      fail($sformatf("slave %0.0f ppm: phase error peak %0.2f codes", ppm, stat_peak));
    if ((stat_sum / real'(stat_count) > 1.5) || (stat_sum / real'(stat_count) < -1.5))
      fail($sformatf(
           "slave %0.0f ppm: phase error mean %0.2f codes", ppm, stat_sum / real'(stat_count)));
    if ((mean_freq - model_freq() > 0.1e-6 * Steps * FreqScale) ||
        (model_freq() - mean_freq > 0.1e-6 * Steps * FreqScale))
      fail($sformatf("slave %0.0f ppm: frequency %0.1f, model %0.1f", ppm, mean_freq, model_freq()
           ));
    if ((wraps - wraps_before < expected_wraps - 2) || (wraps - wraps_before > expected_wraps + 2))
      fail($sformatf(
           "slave %0.0f ppm: %0d wraps, model %0d", ppm, wraps - wraps_before, expected_wraps));
  endtask

  // Holdover, integrator clear and cold start, continuing from a locked slave
  task automatic test_holdover();
    logic signed [FREQ_W-1:0] frozen;
    $display("-- holdover, clear and cold start");
    timing_bus.freeze <= 1'b1;
    wait_cycles(2);
    frozen = timing_bus.freq;
    stats_start();
    wait_cycles(20000);
    stats_on = 1'b0;
    if (timing_bus.freq != frozen) fail("frequency changed in freeze");
    $display("  freeze: phase error mean %0.2f codes, peak %0.2f codes",
             stat_sum / real'(stat_count), stat_peak);
    if (stat_peak > 8.0) fail($sformatf("freeze: phase drifted %0.2f codes", stat_peak));
    timing_bus.freeze <= 1'b0;
    timing_bus.mode   <= MODE_HOLD;
    stats_start();
    wait_cycles(20000);
    stats_on = 1'b0;
    if (timing_bus.freq != frozen) fail("frequency changed in HOLD");
    $display("  HOLD: phase error peak %0.2f codes", stat_peak);
    if (stat_peak > 8.0) fail($sformatf("HOLD: phase drifted %0.2f codes", stat_peak));
    timing_bus.mode <= MODE_TRACK;
    wait_cycles(2000);

    // The slave's clear_int clears the frequency and the centre, which still holds the
    // frequency of the last HOLD
    if (dut.u_loop_filter.centre != frozen) fail("centre left the frequency held in HOLD");
    pulse_clear(1'b0);
    @(posedge clk);
    $display("  clear_int: frequency %0d LSB, centre %0d LSB, held %0d LSB", timing_bus.freq,
             dut.u_loop_filter.centre, frozen);
    if (timing_bus.freq != '0 || dut.u_loop_filter.centre != '0)
      fail("slave clear_int left the frequency or the centre");
    acquire(2000);
    pulse_clear(1'b1);
    @(posedge clk);
    if (timing_bus.freq != '0) fail("cold_start left the frequency");
    if (dut.u_loop_filter.phase[PHASE_FRAC_W+FREQ_FRAC_W-1:0] != '0)
      fail("cold_start left the phase fraction");
    acquire(4096);
  endtask

  // Soft reset in mid-traffic, a walk interrupted by soft reset, forces at 1, 40, 64, 100
  task automatic test_resets_and_forces();
    logic [PI_W-1:0] held;
    logic [PI_W-1:0] codes[4];
    codes = '{7'd1, 7'd40, 7'd64, 7'd100};

    $display("-- soft reset and forces at +200 ppm");
    dsp_rst_n <= 1'b0;
    wait_cycles(2);
    held = timing_bus.pi_code;
    wait_cycles(40);
    if (timing_bus.pi_code != held) fail("soft reset moved pi_code");
    if (timing_bus.freq != '0) fail("soft reset left the frequency");
    dsp_rst_n <= 1'b1;
    acquire(4096);

    foreach (codes[k]) begin
      force_code(codes[k], 300);
      cfg_bus.tr.force_en <= 1'b0;
      wait_cycles(3000);
    end

    // A forced target exactly half a turn away is walked upward
    force_code(7'd20, 50);
    cfg_bus.tr.force_code <= 7'd84;
    do @(posedge clk); while (timing_bus.pi_code == 7'd20);
    if (timing_bus.pi_code != 7'd21) fail("a half-turn force walked down");
    force_code(7'd84, 50);
    cfg_bus.tr.force_en <= 1'b0;
    wait_cycles(3000);

    // Soft reset halfway through a walk, then the walk resumes
    cfg_bus.tr.force_code <= timing_bus.pi_code + 7'd60;
    cfg_bus.tr.force_en   <= 1'b1;
    wait_cycles(20);
    dsp_rst_n <= 1'b0;
    wait_cycles(2);
    held = timing_bus.pi_code;
    wait_cycles(30);
    if (timing_bus.pi_code != held) fail("soft reset moved pi_code during a force walk");
    dsp_rst_n <= 1'b1;
    wait_cycles(100);
    if (timing_bus.pi_code != cfg_bus.tr.force_code) fail("force walk did not resume");
    cfg_bus.tr.force_en <= 1'b0;

    // Block reset in mid-traffic loads the reset code
    rst_n               <= 1'b0;
    dsp_rst_n           <= 1'b0;
    wait_cycles(2);
    rst_n     <= 1'b1;
    dsp_rst_n <= 1'b1;
    @(posedge clk);
    if (timing_bus.pi_code != '0) fail("rst_n did not load the reset code");
    acquire(8192);
    stats_start();
    wait_cycles(20000);
    stats_on = 1'b0;
    $display("  after resets and forces: phase error peak %0.2f codes", stat_peak);
    if (stat_peak > 8.0) fail("no lock after resets and forces");
  endtask

  // Master coarse search against the model's energy per phase
  task automatic test_search();
    real energy[16];
    real best;
    int best_code;
    int chosen;
    int waited;
    longint slips_before;

    $display("-- master search");
    set_far_end(0.0, 0.7);
    timing_bus.role_master <= 1'b1;
    timing_bus.mode <= MODE_HOLD;
    set_gear(2);
    cfg_bus.tr.search_dwell <= 16'd4096;
    block_reset();
    best = 0.0;
    best_code = 0;
    for (int k = 0; k < 16; k++) begin
      energy[k] = model_energy((real'(8 * k + 4) / Steps - far_phase) -
                               $floor(real'(8 * k + 4) / Steps - far_phase));
      if (energy[k] > best) begin
        best = energy[k];
        best_code = 8 * k + 4;
      end
    end
    slips_before = slips_fwd + slips_bwd;
    done_pulses  = 0;
    timing_bus.mode <= MODE_TRAIN;
    waited = 0;
    while (!timing_bus.search_done && waited < 16 * (4096 + 200) + 400) begin
      @(posedge clk);
      waited++;
    end
    if (!timing_bus.search_done) fail("search_done never pulsed");
    @(posedge clk);
    chosen = int'(timing_bus.pi_code);
    for (int k = 0; k < 16; k++)
      $display(
          "  code %3d  model energy %8.1f%s",
          8 * k + 4,
          energy[k],
          (8 * k + 4 == chosen) ? "  <- chosen" : ""
      );
    $display("  search chose %0d after %0d cycles, model best %0d", chosen, waited, best_code);
    if (energy[(chosen-4)/8] < 0.95 * best || (chosen % 8) != 4)
      fail($sformatf("search chose %0d, model best %0d", chosen, best_code));
    wait_cycles(500);
    if (timing_bus.pi_code != PI_W'(chosen)) fail("code left the search result");
    if (done_pulses != 1) fail($sformatf("search_done pulsed %0d times", done_pulses));
    if (slips_fwd + slips_bwd != slips_before) fail("search crossed the wrap");
  endtask

  // Forced crossings: one slip per crossing in the master, none in the slave
  task automatic test_forced_slips();
    longint fwd_before_tie;
    longint bwd_before_tie;
    $display("-- forced crossings");
    timing_bus.mode <= MODE_TRACK;
    for (int role = 1; role >= 0; role--) begin
      longint fwd_before;
      longint bwd_before;
      timing_bus.role_master <= role[0];
      force_code(7'd120, 20);
      fwd_before = slips_fwd;
      bwd_before = slips_bwd;
      force_code(7'd8, 20);
      force_code(7'd126, 20);
      force_code(7'd1, 20);
      cfg_bus.tr.force_en <= 1'b0;
      @(posedge clk);
      $display("  role %s: %0d forward and %0d backward slips", role ? "master" : "slave",
               slips_fwd - fwd_before, slips_bwd - bwd_before);
      if (role == 1 && (slips_fwd - fwd_before != 2 || slips_bwd - bwd_before != 1))
        fail("master: wrong slip count on forced crossings");
      if (role == 0 && (slips_fwd != fwd_before || slips_bwd != bwd_before))
        fail("slave: slip on a wrap");
    end

    // Half a turn from code 0 goes up, so the master walks to 64 without a slip
    timing_bus.role_master <= 1'b1;
    force_code(7'd0, 20);
    fwd_before_tie = slips_fwd;
    bwd_before_tie = slips_bwd;
    force_code(7'd64, 20);
    cfg_bus.tr.force_en <= 1'b0;
    @(posedge clk);
    if (slips_fwd != fwd_before_tie || slips_bwd != bwd_before_tie)
      fail("master: slip on a half-turn walk up from code 0");
  endtask

  // Master tracking with its lock point on the wrap: hysteresis against repeated slips
  task automatic test_hysteresis();
    longint slips[2];
    int hysteresis[2];
    hysteresis = '{0, int'(TR_HYST_DEF)};
    $display("-- master tracking on the wrap");
    set_far_end(0.0, $ceil(lock_offset) - lock_offset);
    foreach (hysteresis[k]) begin
      timing_bus.role_master <= 1'b1;
      timing_bus.mode <= MODE_TRACK;
      cfg_bus.tr.hysteresis <= PI_W'(hysteresis[k]);
      block_reset();
      acquire(2000);
      set_gear(2);
      slips[k] = slips_fwd + slips_bwd;
      stats_start();
      wait_cycles(40000);
      stats_on = 1'b0;
      slips[k] = slips_fwd + slips_bwd - slips[k];
      $display("  hysteresis %0d: %0d slips in 40000 cycles, phase error peak %0.2f codes",
               hysteresis[k], slips[k], stat_peak);
      if (stat_peak > 8.0) fail("master lost lock on the wrap");
    end
    if (slips[1] != 0) fail($sformatf("%0d slips with hysteresis %0d", slips[1], TR_HYST_DEF));
    if (slips[0] < 2) fail("lock point on the wrap did not dither across it without hysteresis");
    cfg_bus.tr.hysteresis <= TR_HYST_DEF;
  endtask

  // Wrap hysteresis off outside TRACK: in TRACK_FD the dead band alone keeps a lock point on the
  // wrap from dithering across it, and in HOLD a code held at the wrap crosses at once
  task automatic test_wrap_modes();
    longint slips;
    longint forward;
    $display("-- master on the wrap in TRACK_FD and HOLD");
    set_far_end(0.0, $ceil(lock_offset) - lock_offset);
    timing_bus.role_master <= 1'b1;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(2000);
    timing_bus.mode <= MODE_TRACK_FD;
    slips = slips_fwd + slips_bwd;
    stats_start();
    wait_cycles(40000);
    stats_on = 1'b0;
    slips = slips_fwd + slips_bwd - slips;
    $display("  TRACK_FD: %0d slips in 40000 cycles, phase error peak %0.2f codes", slips,
             stat_peak);
    if (slips > 1) fail($sformatf("%0d slips on the wrap in TRACK_FD", slips));

    // Lock point at code 2, 3 codes from 127, approached from below and held at 127 in TRACK
    // with a hysteresis of 4 (3 Kd = 3.6 X rounds to 4). HOLD then walks 4 codes to code 3 on a
    // frequency cleared as in window 3.
    set_far_end(0.0, $ceil(lock_offset) - lock_offset + 2.0 / Steps);
    cfg_bus.tr.hysteresis <= PI_W'(4);
    timing_bus.mode <= MODE_TRACK;
    force_code(7'd118, 10);
    set_gear(3);
    cfg_bus.tr.force_en <= 1'b0;
    forward = slips_fwd;
    wait_cycles(30000);
    $display("  TRACK: code %0d, %0d forward slips", timing_bus.pi_code, slips_fwd - forward);
    if (timing_bus.pi_code != CodeMax || slips_fwd != forward)
      fail("TRACK: code not held at 127 by the hysteresis");
    timing_bus.mode <= MODE_HOLD;
    pulse_clear(1'b0);
    wait_cycles(100);
    $display("  HOLD: code %0d, %0d forward slips, frequency %0d", timing_bus.pi_code,
             slips_fwd - forward, timing_bus.freq);
    if (slips_fwd != forward + 1) fail("HOLD: held code did not cross the wrap once");
    if (timing_bus.freq != '0) fail("HOLD: master clear_int left the frequency");
    if (timing_bus.pi_code != 7'd3)
      fail($sformatf("HOLD: code %0d after the crossing, expected 3", timing_bus.pi_code));
    cfg_bus.tr.hysteresis <= TR_HYST_DEF;
    timing_bus.mode <= MODE_TRACK;
  endtask

  // Master TRACK_FD with a slow drift (2 ppm): the code follows in single steps
  // without dither, and the phase error stays within the dead band plus the lag
  task automatic test_dead_band();
    longint changes[2];
    real peak[2];
    real drift;
    loop_mode_e modes[2];
    modes = '{MODE_TRACK, MODE_TRACK_FD};
    $display("-- master dead band with drift");
    set_far_end(2.0, 0.3);
    drift = 40000.0 * 2.0e-6 * Steps;
    timing_bus.role_master <= 1'b1;
    cfg_bus.tr.dead_band   <= 4'd2;
    foreach (modes[k]) begin
      timing_bus.mode <= MODE_TRACK;
      block_reset();
      acquire(2000);
      timing_bus.mode <= modes[k];
      wait_cycles(5000);
      changes[k] = code_changes;
      stats_start();
      wait_cycles(40000);
      stats_on = 1'b0;
      changes[k] = code_changes - changes[k];
      peak[k] = stat_peak;
      $display(
          "  %s: %0d code changes in 40000 cycles (drift %0.1f codes), phase error peak %0.2f codes",
          modes[k].name(), changes[k], drift, stat_peak);
    end
    if (peak[0] > 8.0 || peak[1] > 6.0) fail("master lost lock with the dead band");
    if (real'(changes[1]) > drift + 2.0) fail("dead band: more code changes than the drift needs");
    if (real'(changes[1]) < drift - 2.0) fail("dead band: code did not follow the drift");
    if (changes[1] * 4 > changes[0]) fail("dead band did not reduce code changes");
    cfg_bus.tr.dead_band <= TR_DEAD_BAND_DEF;
  endtask

  // Puts the master's lock point the given number of codes above its present code
  task automatic place_lock_point(input real codes);
    set_far_end(0.0, (real'(timing_bus.pi_code) + codes) / Steps - lock_offset);
  endtask

  // Master in TRACK_FD on a still round trip 0.3 code off its code: the frequency holds and the
  // code stays, where the earlier loop integrated the mean error open loop
  task automatic test_duplex_still();
    logic signed [FREQ_W-1:0] held;
    longint changes;
    longint events;
    longint moved;
    real dev_sum;
    real dev_square;
    real dev_std;
    longint dev_count;
    logic [PI_W-1:0] code;
    $display("-- master in TRACK_FD, round trip 0.3 code off the code");
    set_far_end(0.0, 0.3);
    timing_bus.role_master <= 1'b1;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(8192);
    timing_bus.mode <= MODE_TRACK_FD;
    wait_cycles(2);
    place_lock_point(0.3);
    held = timing_bus.freq;
    changes = code_changes;
    events = sat_events;
    moved = 0;
    dev_sum = 0.0;
    dev_square = 0.0;
    dev_count = 0;
    for (int k = 0; k < 300000; k++) begin
      @(posedge clk);
      if (timing_bus.freq != held) moved++;
      if (k >= 20000) begin
        dev_sum += real'(dut.u_loop_filter.filtered_error) / FreqScale;
        dev_square += (real'(dut.u_loop_filter.filtered_error) / FreqScale) ** 2;
        dev_count++;
      end
    end
    dev_std = $sqrt(dev_square / real'(dev_count) - (dev_sum / real'(dev_count)) ** 2);
    $display("  %0d code changes, frequency %0d LSB moved in %0d cycles, %0d saturation events",
             code_changes - changes, held, moved, sat_events - events);
    $display("  filtered error %0.3f X, standard deviation %0.3f X (model %0.2f X for 0.3 code)",
             dev_sum / real'(dev_count), dev_std, 0.3 * model_slope());
    if (moved != 0) fail("frequency moved in the master's TRACK_FD");
    if (code_changes != changes) fail("code moved for a still round trip 0.3 code off");
    if (sat_events != events) fail("saturation event in the master's TRACK_FD");

    // The lock point 0.7 code away gives 0.84 X at this slope, what a far end one code away gives
    // on the steepest profile, with the noise raised threefold
    noise_rms = 3.0 * NoiseRms;
    place_lock_point(0.7);
    wait_cycles(20000);
    changes = code_changes;
    dev_sum = 0.0;
    dev_square = 0.0;
    dev_count = 0;
    for (int k = 0; k < DuplexSymbols; k++) begin
      @(posedge clk);
      dev_sum += real'(dut.u_loop_filter.filtered_error) / FreqScale;
      dev_square += (real'(dut.u_loop_filter.filtered_error) / FreqScale) ** 2;
      dev_count++;
    end
    dev_std = $sqrt(dev_square / real'(dev_count) - (dev_sum / real'(dev_count)) ** 2);
    $display(
        "  0.7 code off, noise x3: %0d code changes in %0d cycles, filtered error %0.3f X, sigma %0.3f X",
        code_changes - changes, DuplexSymbols, dev_sum / real'(dev_count), dev_std);
    noise_rms = NoiseRms;
    if (code_changes != changes) fail("code moved for a still round trip 0.7 code off");
    if (timing_bus.freq != held) fail("frequency moved in the master's TRACK_FD");

    // Soft reset in TRACK_FD holds the code and clears the frequency, its centre and dev
    dsp_rst_n <= 1'b0;
    wait_cycles(2);
    code = timing_bus.pi_code;
    wait_cycles(20);
    if (timing_bus.pi_code != code) fail("soft reset moved pi_code in TRACK_FD");
    dsp_rst_n <= 1'b1;
    @(posedge clk);
    if (timing_bus.freq != '0 || dut.u_loop_filter.centre != '0 || dut.u_loop_filter.filtered_error != '0)
      fail("soft reset left the frequency, its centre or dev");
    changes = code_changes;
    wait_cycles(20000);
    $display("  soft reset: %0d code changes in the 20000 cycles after it", code_changes - changes);
    if (code_changes != changes) fail("code moved after a soft reset in TRACK_FD");

    // Block reset in TRACK_FD loads code 0, and the dead band walks the code back to the far end
    rst_n <= 1'b0;
    dsp_rst_n <= 1'b0;
    wait_cycles(2);
    rst_n <= 1'b1;
    dsp_rst_n <= 1'b1;
    @(posedge clk);
    if (timing_bus.pi_code != '0) fail("rst_n did not load the reset code in TRACK_FD");
    wait_cycles(60000);
    stats_start();
    wait_cycles(Block);
    stats_on = 1'b0;
    $display("  block reset: code %0d after 60000 cycles, phase error %0.2f codes",
             timing_bus.pi_code, block_worst);
    if (block_worst > 1.5 / model_slope() + 1.0) fail("TRACK_FD did not walk back after rst_n");
  endtask

  // Slope of the model S-curve at the lock point, X per code
  function automatic real model_slope();
    return (model_scurve(lock_offset - 0.5 / Steps) - model_scurve(lock_offset + 0.5 / Steps));
  endfunction

  // Slave in TRACK_FD: the reference turns the code at the held frequency, single steps in the
  // direction of freq, and the dead band corrects the rest
  task automatic test_duplex_slave(input real ppm);
    longint ups;
    longint downs;
    real error_ppm;
    real rate;
    real bound;
    real expected;
    longint allowed;
    $display("-- slave in TRACK_FD at %0.0f ppm", ppm);
    set_far_end(ppm, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(40000);
    timing_bus.mode <= MODE_TRACK_FD;
    @(posedge clk);
    error_ppm = (real'(timing_bus.freq) - model_freq()) / (FreqScale * CodesPerPpm);
    wait_cycles(2);
    ups   = code_ups;
    downs = code_downs;
    stats_start();
    wait_cycles(DuplexSymbols);
    stats_on = 1'b0;
    ups = code_ups - ups;
    downs = code_downs - downs;
    rate = CodesPerPpm * ((error_ppm < 0.0) ? -error_ppm : error_ppm);
    bound = (real'(TR_DEAD_BAND_DEF) + 0.5) / model_slope() + rate * 4096.0 +
        ((rate * real'(TR_BAND_DWELL) < 1.0 / model_slope()) ?
         rate * real'(TR_BAND_DWELL) : 1.0 / model_slope()) + 1.0;
    expected = real'(DuplexSymbols) * CodesPerPpm * ((ppm < 0.0) ? -ppm : ppm);
    $display(
        "  frequency %0.3f ppm off the far end, %0d steps up and %0d down in %0d cycles (%0.0f expected)",
        error_ppm, ups, downs, DuplexSymbols, expected);
    $display("  phase error worst block mean %0.2f codes (bound %0.2f), peak %0.2f codes",
             block_worst, bound, stat_peak);
    if (block_worst > bound)
      fail($sformatf("slave %0.0f ppm in TRACK_FD: phase error %0.2f codes", ppm, block_worst));
    if (ppm == 0.0) begin
      allowed = 2 * longint'(real'(DuplexSymbols) * rate + 0.999);
      if (ups + downs > allowed)
        fail($sformatf("slave at 0 ppm: %0d code changes, %0d allowed", ups + downs, allowed));
    end else begin
      if (real'(ups + downs) > expected + 8.0 || real'(ups + downs) < expected - 8.0)
        fail($sformatf("slave at %0.0f ppm: %0d steps", ppm, ups + downs));
      if (timing_bus.freq < 0 ? ups != 0 : downs != 0)
        fail($sformatf("slave at %0.0f ppm: a step against the frequency", ppm));

      // A far end that jumps 3 codes against the frequency drops reference steps instead
      far_phase += ((ppm > 0.0) ? 3.0 : -3.0) / Steps;
      ups   = code_ups;
      downs = code_downs;
      wait_cycles(20000);
      ups = code_ups - ups;
      downs = code_downs - downs;
      expected = 20000.0 * CodesPerPpm * ((ppm < 0.0) ? -ppm : ppm) - 3.0;
      $display("  far end 3 codes back: %0d steps up and %0d down in 20000 cycles (%0.0f expected)",
               ups, downs, expected);
      if (timing_bus.freq < 0 ? ups != 0 : downs != 0)
        fail($sformatf("slave at %0.0f ppm: a step against the frequency after a jump", ppm));
      if (real'(ups + downs) > expected + 2.0 || real'(ups + downs) < expected - 2.0)
        fail($sformatf("slave at %0.0f ppm: %0d steps after a jump", ppm, ups + downs));
    end
    timing_bus.mode <= MODE_TRACK;
  endtask

  // Freeze in TRACK_FD: the master's code stands with the filtered error and the dwell count
  // held, and the slave's reference keeps turning the code at its frequency
  task automatic test_duplex_freeze();
    logic signed [FREQ_W-1:0] held;
    logic signed [PHASE_FRAC_W+FREQ_FRAC_W+PI_W-1:0] filtered;
    logic [TR_BAND_DWELL_W-1:0] dwell;
    logic [PI_W-1:0] code;
    logic signed [PI_W:0] band;
    longint changes;
    longint ups;
    longint downs;
    longint waited;
    longint counted;
    longint restarts;
    longint expected_wait;
    real expected;
    $display("-- freeze in TRACK_FD");
    set_far_end(0.0, 0.3);
    timing_bus.role_master <= 1'b1;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(8192);
    timing_bus.mode <= MODE_TRACK_FD;
    wait_cycles(2);
    place_lock_point(FreezeLevel / model_slope());
    changes = code_changes;

    // Our own dwell count of the level beyond the band, read one cycle at a time
    band = $signed({1'b0, TR_DEAD_BAND_DEF});
    counted = 0;
    restarts = 0;
    waited = 0;
    @(posedge clk);
    #1;
    while (counted < FreezeDwell && waited < 40000) begin
      if (dut.u_loop_filter.level > band) begin
        counted++;
      end else begin
        if (counted != 0) restarts++;
        counted = 0;
      end
      @(posedge clk);
      #1;
      waited++;
    end
    if (counted < FreezeDwell) fail("freeze: filtered error never stayed beyond the band");
    if (code_changes != changes) fail("freeze: code moved before the freeze");

    // Frozen from this cycle on
    timing_bus.freeze <= 1'b1;
    held = timing_bus.freq;
    code = timing_bus.pi_code;
    filtered = dut.u_loop_filter.filtered_error;
    dwell = dut.u_loop_filter.dwell_count;
    if (longint'(dwell) != counted)
      fail($sformatf("freeze: dwell count %0d, %0d cycles beyond the band", dwell, counted));
    repeat (FreezeCycles) @(posedge clk);
    #1;
    $display(
        "  master: level %0d, dwell %0d (%0d restarts before it), %0d code changes in %0d frozen cycles",
        dut.u_loop_filter.level, dwell, restarts, code_changes - changes, FreezeCycles);
    if (code_changes != changes) fail("freeze: master code moved in TRACK_FD");
    if (dut.u_loop_filter.filtered_error != filtered || dut.u_loop_filter.dwell_count != dwell)
      fail("freeze: filtered error or dwell count moved");
    if (timing_bus.freq != held) fail("freeze: master frequency moved");

    // The dwell goes on from the held count, so the step comes in the (4,096 - count)th cycle after
    // the release, and the code shows it two edges later (reference, then slew limiter)
    timing_bus.freeze <= 1'b0;
    expected_wait = longint'(TR_BAND_DWELL) - counted + 1;
    waited = 0;
    while (timing_bus.pi_code == code && waited < 20000) begin
      if (waited < expected_wait - 1 && dut.u_loop_filter.level <= band)
        fail($sformatf("freeze: level back in the band %0d cycles after the release", waited));
      @(posedge clk);
      #1;
      waited++;
    end
    $display("  master: first step %0d cycles after the release (%0d expected)", waited,
             expected_wait);
    if (timing_bus.pi_code == code) fail("freeze: no step after the freeze");
    if (waited != expected_wait)
      fail($sformatf(
           "freeze: step %0d cycles after the release, %0d expected", waited, expected_wait));

    // Slave at +200 ppm: the reference turns the code while frozen, and nothing else moves
    set_far_end(200.0, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(40000);
    timing_bus.mode <= MODE_TRACK_FD;
    wait_cycles(1000);
    timing_bus.freeze <= 1'b1;
    wait_cycles(2);
    held = timing_bus.freq;
    filtered = dut.u_loop_filter.filtered_error;
    ups = code_ups;
    downs = code_downs;
    wait_cycles(20000);
    ups = code_ups - ups;
    downs = code_downs - downs;
    expected = 20000.0 * real'(held) / FreqScale;
    $display("  slave: %0d steps up and %0d down in 20000 frozen cycles (%0.1f from freq)", ups,
             downs, expected);
    if (timing_bus.freq != held || dut.u_loop_filter.filtered_error != filtered)
      fail("freeze: slave frequency or filtered error moved");
    if (real'(downs - ups) > -expected + 1.0 || real'(downs - ups) < -expected - 1.0)
      fail("freeze: slave reference did not turn the code at freq");
    timing_bus.freeze <= 1'b0;
    timing_bus.mode   <= MODE_TRACK;
  endtask

  // Freeze in the first TRACK_FD cycle: the entry still puts the reference on the code of that edge
  // and the rest of the phase into the filtered error, and the freeze holds them from there
  task automatic test_duplex_freeze_entry();
    logic [PHASE_FRAC_W+FREQ_FRAC_W+PI_W-1:0] phase;
    logic [PHASE_FRAC_W+FREQ_FRAC_W+PI_W-1:0] reference;
    logic signed [PHASE_FRAC_W+FREQ_FRAC_W+PI_W-1:0] rest;
    logic signed [FREQ_W-1:0] held;
    logic [PI_W-1:0] code;
    logic master;
    longint changes;
    longint ups;
    longint downs;
    real expected;
    for (int role = 0; role < 2; role++) begin
      master = (role == 0);
      if (master) $display("-- freeze in the first TRACK_FD cycle, master");
      else $display("-- freeze in the first TRACK_FD cycle, slave at +200 ppm");
      set_far_end(master ? 0.0 : 200.0, master ? 0.3 : 0.62);
      timing_bus.role_master <= master;
      timing_bus.mode <= MODE_TRACK;
      block_reset();
      acquire(master ? 8192 : 40000);
      @(posedge clk);
      #1;

      // Entry and freeze in the same cycle
      timing_bus.mode   <= MODE_TRACK_FD;
      timing_bus.freeze <= 1'b1;
      phase = dut.u_loop_filter.phase;
      @(posedge clk);
      #1;
      code = timing_bus.pi_code;
      held = timing_bus.freq;
      rest = phase - {code, (PHASE_FRAC_W + FREQ_FRAC_W)'(0)};
      $display("  entry on code %0d, rest of the phase %0.4f code", code, real'(rest) / FreqScale);
      if (rest == '0) fail("freeze at entry: the phase had no rest to carry over");
      if (dut.u_loop_filter.phase != {code, (PHASE_FRAC_W + FREQ_FRAC_W)'(0)})
        fail("freeze at entry: reference not on the code of the entry edge");
      if (dut.u_loop_filter.filtered_error != rest)
        fail("freeze at entry: filtered error is not the rest of the phase");
      if (dut.u_loop_filter.dwell_count != '0) fail("freeze at entry: dwell count not cleared");

      // Frozen: the master's reference stands, the slave's turns at freq
      changes = code_changes;
      ups = code_ups;
      downs = code_downs;
      repeat (EntryFreezeCycles) @(posedge clk);
      #1;
      ups = code_ups - ups;
      downs = code_downs - downs;
      reference = {code, (PHASE_FRAC_W + FREQ_FRAC_W)'(0)} +
          (master ? '0 : (PHASE_FRAC_W + FREQ_FRAC_W + PI_W)'(longint'(EntryFreezeCycles) * longint'(held)));
      expected = master ? 0.0 : real'(EntryFreezeCycles) * real'(held) / FreqScale;
      $display("  %0d steps up and %0d down in %0d frozen cycles (%0.1f from freq)", ups, downs,
               EntryFreezeCycles, expected);
      if (dut.u_loop_filter.phase != reference) fail("freeze at entry: reference off its rule");
      if (dut.u_loop_filter.filtered_error != rest || dut.u_loop_filter.dwell_count != '0)
        fail("freeze at entry: filtered error or dwell count moved");
      if (timing_bus.freq != held) fail("freeze at entry: frequency moved");
      if (master && code_changes != changes) fail("freeze at entry: master code moved");
      if (real'(ups - downs) > expected + 1.0 || real'(ups - downs) < expected - 1.0)
        fail("freeze at entry: slave reference did not turn the code at freq");

      // Released: the master's reference keeps a zero fraction and its code stands
      timing_bus.freeze <= 1'b0;
      changes = code_changes;
      wait_cycles(20000);
      #1;
      $display("  %0d code changes in the 20000 cycles after the release", code_changes - changes);
      if (master && dut.u_loop_filter.phase[PHASE_FRAC_W+FREQ_FRAC_W-1:0] != '0)
        fail("freeze at entry: master reference left a fraction");
      if (master && code_changes != changes) fail("freeze at entry: master code moved after it");
      timing_bus.mode <= MODE_TRACK;
    end
  endtask

  // Slave frequency nudge: a gear-3 estimate 28.6 ppm off settles, and a far end that moves by
  // 2 ppm is followed
  task automatic test_duplex_nudge();
    real error_ppm;
    longint settled;
    longint ups;
    longint downs;
    real rate;
    real bound;
    $display("-- slave frequency nudge in TRACK_FD");
    set_far_end(-228.6, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(40000);
    retune_far_end(-200.0);
    timing_bus.mode <= MODE_TRACK_FD;
    ups = code_ups;
    downs = code_downs;
    settled = -1;
    for (int k = 0; k < 250000; k++) begin
      @(posedge clk);
      error_ppm = (real'(timing_bus.freq) - model_freq()) / (FreqScale * CodesPerPpm);
      if (error_ppm > 0.2 || error_ppm < -0.2) settled = -1;
      else if (settled < 0) settled = k;
      if (k == 150000) stats_start();
    end
    stats_on = 1'b0;
    rate = CodesPerPpm * ((error_ppm < 0.0) ? -error_ppm : error_ppm);
    bound = (real'(TR_DEAD_BAND_DEF) + 0.5) / model_slope() + rate * 4096.0 +
        ((rate * real'(TR_BAND_DWELL) < 1.0 / model_slope()) ?
         rate * real'(TR_BAND_DWELL) : 1.0 / model_slope()) + 1.0;
    $display("  28.6 ppm off: within 0.2 ppm from cycle %0d, %0.3f ppm off after 250000 cycles",
             settled, error_ppm);
    $display(
        "  %0d steps up and %0d down, worst block after 150000 cycles %0.2f codes (bound %0.2f)",
        code_ups - ups, code_downs - downs, block_worst, bound);
    if (settled < 0 || settled > 200000) fail("nudge: 28.6 ppm error did not settle");
    if (block_worst > bound) fail("nudge: phase error after settling");

    retune_far_end(-198.0);
    settled = -1;
    for (int k = 0; k < 200000; k++) begin
      @(posedge clk);
      error_ppm = (real'(timing_bus.freq) - model_freq()) / (FreqScale * CodesPerPpm);
      if (error_ppm > 0.3 || error_ppm < -0.3) settled = -1;
      else if (settled < 0) settled = k;
    end
    $display("  far end 2 ppm up: within 0.3 ppm from cycle %0d, %0.3f ppm off after 200000",
             settled, error_ppm);
    if (settled < 0 || settled > 150000) fail("nudge: 2 ppm change not followed");
    timing_bus.mode <= MODE_TRACK;
  endtask

  // Entry into TRACK_FD at every offset to the slave's TRACK steps at +20 ppm: the code takes at
  // most the step TRACK asked for and never steps back
  task automatic test_duplex_entry();
    logic [PI_W-1:0] previous;
    longint entries_back;
    logic back;
    $display("-- slave entries into TRACK_FD at +20 ppm");
    set_far_end(20.0, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(20000);
    entries_back = 0;
    @(posedge clk);
    #1;
    for (int entry = 0; entry < 400; entry++) begin
      timing_bus.mode <= MODE_TRACK_FD;
      @(posedge clk);
      #1;
      previous = timing_bus.pi_code;
      back = 1'b0;
      repeat (60) begin
        @(posedge clk);
        #1;
        if (circular_step(timing_bus.pi_code, previous) < 0) back = 1'b1;
        previous = timing_bus.pi_code;
      end
      if (back) entries_back++;
      timing_bus.mode <= MODE_TRACK;
      repeat (37) @(posedge clk);
      #1;
    end
    $display("  %0d of 400 entries stepped back", entries_back);
    if (entries_back != 0) fail("entry into TRACK_FD stepped the code back");
  endtask

  // Clip window: centred on the frequency held in HOLD, and on 0 after the slave's clear_int
  task automatic test_freq_window();
    logic signed [FREQ_W-1:0] centre;
    longint high;
    longint low;
    longint peak_high;
    longint peak_low;
    longint limit;
    $display("-- frequency window around the held frequency");
    limit = longint'(TR_FREQ_LIMIT_DEF) <<< TR_FREQ_LIMIT_SHIFT;
    set_far_end(200.0, 0.62);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(4096);
    for (int round = 0; round < 2; round++) begin
      timing_bus.mode <= MODE_HOLD;
      wait_cycles(4);
      if (round == 1) pulse_clear(1'b0);
      @(posedge clk);
      centre = timing_bus.freq;
      if (dut.u_loop_filter.centre != centre)
        fail($sformatf("centre %0d, held frequency %0d", dut.u_loop_filter.centre, centre));
      if (round == 1 && centre != '0) fail($sformatf("clear_int left frequency %0d", centre));
      high = longint'(centre) + limit;
      low = longint'(centre) - limit;
      sat_events = 0;
      peak_high = longint'(centre);
      peak_low = longint'(centre);
      timing_bus.mode <= MODE_TRACK;
      timing_bus.kp_shift <= SHIFT_W'(31);
      timing_bus.ki_shift <= SHIFT_W'(12);
      repeat (40000) begin
        @(posedge clk);
        if (longint'(timing_bus.freq) > peak_high) peak_high = longint'(timing_bus.freq);
        if (longint'(timing_bus.freq) < peak_low) peak_low = longint'(timing_bus.freq);
      end
      set_gear(0);
      $display("  centre %0d LSB: frequency from %0d to %0d LSB, window %0d to %0d, %0d events",
               centre, peak_low, peak_high, low, high, sat_events);
      if (peak_high > high || peak_low < low) fail("frequency left its window");
      if (peak_high != high && peak_low != low) fail("integrator did not reach its window");
      if (sat_events == 0) fail("no sat_event at the window");
      acquire(4096);
    end
  endtask

  // Saturation: none in the runs above; kp_shift = ki_shift = 0 saturates both steps
  task automatic test_saturation();
    logic [TR_FREQ_LIMIT_W-1:0] limits[2];
    longint freq_peak;
    longint expected;
    longint dev_clips;
    limits = '{TR_FREQ_LIMIT_DEF, '0};
    $display("-- saturation");
    $display("  %0d saturation events in gear 0, %0d in the later gears",
             sat_events - sat_after_pull_in, sat_after_pull_in);
    if (sat_after_pull_in != 0)
      fail($sformatf("%0d saturation events after gear 0", sat_after_pull_in));
    set_far_end(0.0, 0.3);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(1000);
    timing_bus.kp_shift <= '0;
    timing_bus.ki_shift <= '0;
    wait_cycles(200);
    set_gear(0);
    $display("  %0d saturation events with both shifts at 0", sat_events);
    if (sat_events == 0) fail("no sat_event with both shifts at 0");

    // The full-duplex deviation clips at +/-64 codes, with an event, under heavy noise
    acquire(1000);
    dev_clips = 0;
    noise_rms = 300.0;
    timing_bus.mode <= MODE_TRACK_FD;
    timing_bus.kp_shift <= SHIFT_W'(1);
    timing_bus.ki_shift <= SHIFT_W'(31);
    repeat (200) begin
      @(posedge clk);
      if (dut.u_loop_filter.filtered_sat_event) begin
        dev_clips++;
        if (!timing_bus.sat_event) fail("deviation clipped without sat_event");
      end
    end
    noise_rms = NoiseRms;
    timing_bus.mode <= MODE_TRACK;
    set_gear(0);
    $display("  %0d deviation clips in TRACK_FD at kp_shift 1", dev_clips);
    if (dev_clips == 0) fail("the deviation never clipped");

    // Integrator alone: without a proportional path the loop winds the frequency up to its limit,
    // the programmed one or the full range, and at these shifts neither step can saturate, so
    // only the integrator raises sat_event
    foreach (limits[k]) begin
      cfg_bus.tr.freq_limit <= limits[k];
      block_reset();
      acquire(1000);
      sat_events = 0;
      freq_peak  = 0;
      timing_bus.kp_shift <= SHIFT_W'(31);
      timing_bus.ki_shift <= SHIFT_W'(12);
      repeat (40000) begin
        @(posedge clk);
        if (longint'(timing_bus.freq) > freq_peak) freq_peak = longint'(timing_bus.freq);
        if (-longint'(timing_bus.freq) > freq_peak) freq_peak = -longint'(timing_bus.freq);
      end
      set_gear(0);
      expected = (limits[k] == '0) ? (64'sd1 <<< (FREQ_W - 1)) :
          (longint'(limits[k]) <<< TR_FREQ_LIMIT_SHIFT);
      $display(
          "  limit %0d: %0d saturation events from the integrator alone, peak frequency %0d LSB",
          limits[k], sat_events, freq_peak);
      if (sat_events == 0) fail("no sat_event when the frequency integrator saturates");
      if (freq_peak > expected || freq_peak < expected - 1)
        fail($sformatf("frequency peak %0d LSB, limit %0d LSB", freq_peak, expected));
    end
    cfg_bus.tr.freq_limit <= TR_FREQ_LIMIT_DEF;
  endtask

  // TRACK_FD at kp_shift 12 and ki_shift 2 to 8, where the integral step would clamp: the step is
  // forced to 0 there, so no clamp reaches a register and neither role raises sat_event
  task automatic test_duplex_step_clamp();
    longint events;
    longint clamps;
    $display("-- integral step clamp in TRACK_FD");
    set_far_end(0.0, 0.3);
    for (int master = 1; master >= 0; master--) begin
      timing_bus.role_master <= 1'(master);
      timing_bus.mode <= MODE_TRACK;
      block_reset();
      acquire(2000);
      timing_bus.mode <= MODE_TRACK_FD;
      wait_cycles(4);
      events = sat_events;
      clamps = 0;
      for (int shift = 2; shift <= 8; shift++) begin
        timing_bus.kp_shift <= SHIFT_W'(12);
        timing_bus.ki_shift <= SHIFT_W'(shift);
        repeat (2000) begin
          @(posedge clk);
          if (dut.u_loop_filter.step_en && dut.u_loop_filter.inc_sat) clamps++;
        end
      end
      set_gear(3);
      wait_cycles(4);
      $display("  %s: %0d clamped integral steps, %0d saturation events",
               master ? "master" : "slave", clamps, sat_events - events);
      if (clamps == 0) fail("no clamped integral step in TRACK_FD");
      if (sat_events != events)
        fail($sformatf("%0d saturation events in TRACK_FD", sat_events - events));
    end
    timing_bus.mode <= MODE_TRACK;
  endtask

  // MAIN_POS moved on a running line with the loop in HOLD, as software does with
  // CTRL.ENABLE = 0, then put back: the cursor follows the new tap one cycle after each write
  task automatic test_main_pos_change();
    logic [FFE_POS_W-1:0] positions[5];
    positions = '{4'd5, 4'd0, 4'd14, 4'd1, 4'(MainPos)};
    $display("-- MAIN_POS changes with the loop in HOLD");
    set_far_end(0.0, 0.3);
    timing_bus.role_master <= 1'b0;
    timing_bus.mode <= MODE_TRACK;
    block_reset();
    acquire(2000);
    timing_bus.mode <= MODE_HOLD;
    wait_cycles(4);
    foreach (positions[k]) begin
      cfg_bus.ffe.main_pos <= positions[k];
      wait_cycles(40);
    end
    timing_bus.mode <= MODE_TRACK;
    acquire(2000);
    stats_start();
    wait_cycles(5000);
    stats_on = 1'b0;
    $display("  back at MAIN_POS %0d: phase error peak %0.2f codes", MainPos, stat_peak);
    if (stat_peak > 8.0) fail("no lock after the MAIN_POS changes");
  endtask

  initial begin
    lock_offset = model_lock_offset();
    set_far_end(0.0, 0.3);
    noise_rms = NoiseRms;
    cycle = 0;
    unwrapped = 0;
    code_seen = '0;
    symbol_seed = 32'h1234_5678;
    noise_seed = 32'h9E37_79B9;
    symbol_next = 0;
    dsp_hist = '0;
    rst_hist = '0;
    soft_hist = '0;
    stats_on = 1'b0;
    wraps = 0;
    slips_fwd = 0;
    slips_bwd = 0;
    code_changes = 0;
    code_ups = 0;
    code_downs = 0;
    step_errors = 0;
    hold_errors = 0;
    slip_errors = 0;
    done_pulses = 0;
    sat_events = 0;
    sat_after_pull_in = 0;
    for (int k = 0; k < RingSize; k++) begin
      fe_valid_ring[k] = 1'b0;
      fe_data_ring[k] = '0;
      fe_decision_ring[k] = SYM_ZERO;
      err_valid_ring[k] = 1'b0;
      err_decision_ring[k] = SYM_ZERO;
    end
    for (int k = 0; k < DecisionHist; k++) decision_hist[k] = SYM_ZERO;

    rst_n = 1'b0;
    dsp_rst_n = 1'b0;
    sample_bus.valid = 1'b0;
    sample_bus.data = '0;
    sample_bus.bw_slicer = '0;
    err_bus.valid = 1'b0;
    err_bus.decision = SYM_ZERO;
    err_bus.slicer_in = '0;
    err_bus.error = '0;
    timing_bus.mode = MODE_HOLD;
    timing_bus.kp_shift = SHIFT_W'(GearKp[0]);
    timing_bus.ki_shift = SHIFT_W'(GearKi[0]);
    timing_bus.clear_int = 1'b0;
    timing_bus.cold_start = 1'b0;
    timing_bus.role_master = 1'b0;
    timing_bus.freeze = 1'b0;
    cfg_bus.tr.force_en = 1'b0;
    cfg_bus.tr.force_code = '0;
    cfg_bus.tr.hysteresis = TR_HYST_DEF;
    cfg_bus.tr.dead_band = TR_DEAD_BAND_DEF;
    cfg_bus.tr.freq_limit = TR_FREQ_LIMIT_DEF;
    cfg_bus.tr.search_dwell = TR_SEARCH_DWELL_DEF;
    cfg_bus.ffe.main_pos = FFE_POS_W'(MainPos);
    cfg_bus.ffe.main_value = FFE_MAIN_VALUE_DEF;
    cfg_bus.ffe.leak_shift = '0;
    cfg_bus.ffe.leak_interval = '0;
    wait_cycles(3);

    $display("model: lock offset %0.4f UI after the symbol start (%0.2f codes after the peak)",
             lock_offset, (lock_offset - PulseOrder * PulseTau) * Steps);
    test_scurve();
    test_slave(200.0, 600000);
    test_holdover();
    test_resets_and_forces();
    test_slave(-200.0, 600000);
    test_search();
    test_forced_slips();
    test_hysteresis();
    test_wrap_modes();
    test_dead_band();
    test_duplex_still();
    test_duplex_slave(0.0);
    test_duplex_slave(200.0);
    test_duplex_slave(-200.0);
    test_saturation();
    test_freq_window();
    test_duplex_freeze();
    test_duplex_freeze_entry();
    test_duplex_nudge();
    test_duplex_entry();
    test_duplex_step_clamp();
    test_main_pos_change();

    $display("total: %0d wraps, %0d forward and %0d backward slips, %0d cycles", wraps, slips_fwd,
             slips_bwd, cycle);
    if (step_errors != 0) fail($sformatf("%0d pi_code steps larger than one", step_errors));
    if (hold_errors != 0) fail($sformatf("%0d pi_code moves in soft reset", hold_errors));
    if (slip_errors != 0) fail($sformatf("%0d slips off a master crossing", slip_errors));
    $display("TEST tr PASS");
    $finish;
  end

endmodule

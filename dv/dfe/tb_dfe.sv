// DFE and slicer unit testbench
module tb_dfe;
  import dfy_pkg::*;

  localparam int unsigned TAPS = DFE_TAPS;
  localparam int unsigned SEED = 32'd20261;
  localparam longint AccMax = (64'sd1 <<< (DFE_ACC_W - 1)) - 1;
  localparam longint AccMin = -AccMax - 1;
  localparam longint ZMax = (64'sd1 <<< (Z_W - 1)) - 1;
  localparam longint ZMin = -ZMax - 1;
  localparam int unsigned MAX_SYMBOLS = 65536;

  logic clk;
  logic rst_n;
  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #7.44 clk = ~clk;

  dfy_eq_if eq_bus ();
  dfy_sample_if sample_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  dfy_cfg_if cfg_bus ();

  dfy_dfe_slicer #(
      .TAPS(TAPS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .eq    (eq_bus.dst),
      .sample(sample_bus.dfe),
      .err   (err_bus.src),
      .loop  (loop_bus.unit),
      .cfg   (cfg_bus.dfe_unit)
  );

  // Stimulus state
  int unsigned errors = 0;
  string first_error = "";
  int unsigned bubble_percent = 10;
  int unsigned symbol_count = 0;
  longint channel[TAPS+1];
  int unsigned noise_amp = 0;
  logic random_data = 1'b1;
  int signed tx_history[TAPS+1];

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 10) $display("%0t ERROR %s", $time, what);
  endtask

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint sym_value(input sym_t s);
    case (s)
      SYM_POS: return 1;
      SYM_NEG: return -1;
      default: return 0;
    endcase
  endfunction

  function automatic sym_t value_sym(input longint v);
    if (v > 0) return SYM_POS;
    if (v < 0) return SYM_NEG;
    return SYM_ZERO;
  endfunction

  // Reference model, written from the unit description. It steps once per clock in the
  // middle of the cycle, first checking the outputs of this cycle and then forming the state
  // of the next one.
  longint acc[TAPS];
  longint shadow[TAPS];
  longint tap_at_arrival[MAX_SYMBOLS][TAPS];
  longint decision_of[MAX_SYMBOLS];
  int unsigned arrivals = 0;

  typedef struct {
    logic   valid;
    int     symbol;
    longint decision;
    longint slicer_in;
    longint error;
  } out_t;
  out_t pipe[2];

  logic inc_valid = 1'b0;
  longint inc_value = 0;
  logic inc_tie = 1'b0;
  int unsigned negative_ties_seen = 0;
  longint inc_regressor[1:TAPS];
  int unsigned leak_count = 0;
  logic large_expected = 1'b0;
  logic sat_expected = 1'b0;
  int unsigned force_clamp_seen = 0;
  longint read_expected = 0;
  logic model_live = 1'b0;

  task automatic model_reset();
    for (int k = 0; k < TAPS; k++) begin
      acc[k] = 0;
      shadow[k] = 0;
    end
    pipe[0].valid = 1'b0;
    pipe[1].valid = 1'b0;
    inc_valid = 1'b0;
    inc_tie = 1'b0;
    leak_count = 0;
    large_expected = 1'b0;
    sat_expected = 1'b0;
    read_expected = 0;
    arrivals = 0;
  endtask

  function automatic longint tap_z(input longint accumulator);
    return accumulator >>> DFE_COEF_FRAC;
  endfunction

  task automatic model_step();
    out_t arriving;
    longint level;
    longint half;
    longint sum;
    longint z;
    longint d;
    longint next_acc[TAPS];
    logic clipped;
    logic update;
    logic leak;
    int unsigned shift;
    longint scaled;
    longint magnitude;
    int n;

    // Check this cycle
    if (err_bus.valid !== pipe[1].valid) begin
      fail($sformatf("err.valid %0b expected %0b", err_bus.valid, pipe[1].valid));
    end else if (pipe[1].valid) begin
      if (sym_value(
              err_bus.decision
          ) != pipe[1].decision || longint'(err_bus.slicer_in) != pipe[1].slicer_in ||
              longint'(err_bus.error) != pipe[1].error) begin
        fail($sformatf(
             "symbol %0d: got d=%0d z=%0d e=%0d expected d=%0d z=%0d e=%0d",
             pipe[1].symbol,
             sym_value(
                 err_bus.decision
             ),
             err_bus.slicer_in,
             err_bus.error,
             pipe[1].decision,
             pipe[1].slicer_in,
             pipe[1].error
             ));
      end
    end
    if (cfg_bus.large_err !== large_expected) fail("large_err mismatch");
    if (loop_bus.sat_event !== sat_expected) fail("sat_event mismatch");
    if (longint'($signed(loop_bus.read_data)) != read_expected) begin
      fail($sformatf("read_data %0d expected %0d", $signed(loop_bus.read_data), read_expected));
    end

    // Large error seen next cycle
    large_expected = pipe[1].valid &&
        ((pipe[1].error > longint'(cfg_bus.dfe.large_err_thresh)) ||
         (pipe[1].error < -longint'(cfg_bus.dfe.large_err_thresh)));

    // Direct-form slicer for an arriving symbol
    level = longint'(cfg_bus.dfe.slicer_level);
    half = level >>> 1;
    arriving.valid = eq_bus.valid;
    if (eq_bus.valid) begin
      n = int'(arrivals);
      for (int k = 0; k < TAPS; k++) tap_at_arrival[n][k] = tap_z(acc[k]);
      sum = longint'(eq_bus.data) - longint'(sample_bus.bw_slicer);
      for (int k = 1; k <= TAPS; k++) begin
        if (n - k >= 0) sum -= tap_at_arrival[n-k+1][k-1] * decision_of[n-k];
      end
      z = clamp(sum, ZMin, ZMax);
      d = (z > half) ? 1 : (z < -half) ? -1 : 0;
      decision_of[n] = d;
      arriving.symbol = n;
      arriving.decision = d;
      arriving.slicer_in = z;
      arriving.error = clamp(z - d * level, ZMin, ZMax);
      arrivals++;
    end

    // Tap update from the increment of the previous cycle
    update = inc_valid && loop_bus.mode != MODE_HOLD && !loop_bus.freeze && !loop_bus.restart;
    leak   = 1'b0;
    if (update && inc_tie) negative_ties_seen++;
    if (update) begin
      if (leak_count + 1 >= int'(cfg_bus.dfe.leak_interval)) begin
        leak = cfg_bus.dfe.leak_shift != 0;
        leak_count = 0;
      end else begin
        leak_count++;
      end
    end
    if (loop_bus.restart) leak_count = 0;
    clipped = 1'b0;
    for (int k = 0; k < TAPS; k++) begin
      next_acc[k] = acc[k];
      if (loop_bus.restart) begin
        next_acc[k] = 0;
      end else if (update) begin
        next_acc[k] = acc[k] + inc_value * inc_regressor[k+1];
        if (leak) next_acc[k] -= acc[k] >>> cfg_bus.dfe.leak_shift;
      end
      if (loop_bus.force_valid && loop_bus.force_index == COEF_IDX_W'(k)) begin
        next_acc[k] = longint'($signed(loop_bus.force_data));
        if (next_acc[k] > AccMax || next_acc[k] < AccMin) begin
          clipped = 1'b1;
          force_clamp_seen++;
        end
        if (next_acc[k] > AccMax) next_acc[k] = AccMax;
        if (next_acc[k] < AccMin) next_acc[k] = AccMin;
      end else if (update && (next_acc[k] > AccMax || next_acc[k] < AccMin)) begin
        clipped = 1'b1;
        next_acc[k] = clamp(next_acc[k], AccMin, AccMax);
      end
    end
    sat_expected = clipped;

    // Increment from this cycle's error, 2^-shift in Z units, rounded to nearest with a tie away
    // from zero
    inc_valid = pipe[1].valid && !loop_bus.restart;
    if (pipe[1].valid) begin
      shift = int'(loop_bus.shift);
      scaled = pipe[1].error * (64'sd1 <<< DFE_COEF_FRAC);
      magnitude = (scaled < 0) ? -scaled : scaled;
      inc_tie = 1'b0;
      if (shift > 0) begin
        inc_tie   = scaled < 0 && magnitude % (64'sd1 <<< shift) == (64'sd1 <<< (shift - 1));
        magnitude = (magnitude + (64'sd1 <<< (shift - 1))) >>> shift;
      end
      inc_value = (scaled < 0) ? -magnitude : magnitude;
      for (int k = 1; k <= TAPS; k++) begin
        inc_regressor[k] = (pipe[1].symbol - k >= 0) ? decision_of[pipe[1].symbol-k] : 0;
      end
    end

    // Snapshot and readback
    if (loop_bus.read_index < COEF_IDX_W'(TAPS)) read_expected = shadow[int'(loop_bus.read_index)];
    else read_expected = 0;
    if (loop_bus.snap_req) begin
      for (int k = 0; k < TAPS; k++) shadow[k] = acc[k];
    end

    for (int k = 0; k < TAPS; k++) acc[k] = next_acc[k];
    pipe[1] = pipe[0];
    if (!pipe[0].valid)
      pipe[1] = '{valid: 1'b0, symbol: 0, decision: 0, slicer_in: 0, error: 0};
    pipe[0] = arriving;
  endtask

  // Stimulus reach
  int unsigned sat_seen;
  int unsigned large_seen;
  int unsigned bubble_seen;

  task automatic count_cases();
    if (loop_bus.sat_event) sat_seen++;
    if (cfg_bus.large_err) large_seen++;
    if (!eq_bus.valid) bubble_seen++;
  endtask

  always @(negedge clk) begin
    if (!rst_n) model_reset();
    else if (model_live) begin
      count_cases();
      model_step();
    end
  end

  // Stimulus, driven just after each rising edge
  function automatic longint noise();
    if (noise_amp == 0) return 0;
    return longint'($urandom_range(2 * noise_amp, 0)) - longint'(noise_amp);
  endfunction

  task automatic drive_symbol();
    longint y;
    eq_bus.valid = ($urandom_range(99, 0) >= bubble_percent);
    if (!eq_bus.valid) begin
      eq_bus.data = Z_W'($urandom);
      return;
    end
    if (random_data) begin
      eq_bus.data = Z_W'($urandom);
      if ($urandom_range(3, 0) != 0) eq_bus.data = Z_W'($signed(eq_bus.data) >>> 3);
    end else begin
      for (int k = TAPS; k > 0; k--) tx_history[k] = tx_history[k-1];
      tx_history[0] = int'($urandom_range(2, 0)) - 1;
      y = noise();
      for (int k = 0; k <= TAPS; k++) y += channel[k] * longint'(tx_history[k]);
      eq_bus.data = Z_W'(clamp(y, ZMin, ZMax));
    end
    symbol_count++;
  endtask

  task automatic idle_loop();
    loop_bus.restart = 1'b0;
    loop_bus.force_valid = 1'b0;
    loop_bus.snap_req = 1'b0;
  endtask

  task automatic cycle();
    @(posedge clk);
    #1;
    idle_loop();
    drive_symbol();
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) cycle();
  endtask

  task automatic force_tap(input int unsigned index, input longint value);
    @(posedge clk);
    #1;
    drive_symbol();
    loop_bus.restart = 1'b0;
    loop_bus.snap_req = 1'b0;
    loop_bus.force_valid = 1'b1;
    loop_bus.force_index = COEF_IDX_W'(index);
    loop_bus.force_data = WORD_W'(value);
  endtask

  // Snapshot, then read every tap back through the registered window
  task automatic read_taps(output longint value[TAPS]);
    @(posedge clk);
    #1;
    idle_loop();
    drive_symbol();
    loop_bus.snap_req = 1'b1;
    for (int k = 0; k < TAPS; k++) begin
      @(posedge clk);
      #1;
      idle_loop();
      drive_symbol();
      loop_bus.read_index = COEF_IDX_W'(k);
      @(posedge clk);
      #1;
      idle_loop();
      drive_symbol();
      value[k] = longint'($signed(loop_bus.read_data));
    end
  endtask

  // Random random-data phase with forces, snapshots, restarts and gear changes
  task automatic random_traffic(input int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      #1;
      idle_loop();
      drive_symbol();
      if ($urandom_range(99, 0) < 4) begin
        loop_bus.force_valid = 1'b1;
        loop_bus.force_index = COEF_IDX_W'($urandom_range(TAPS + 1, 0));
        case ($urandom_range(
            3, 0
        ))
          0: loop_bus.force_data = 32'sd524287 + 32'($urandom_range(9, 0));
          1: loop_bus.force_data = -32'sd524288 - 32'($urandom_range(9, 0));
          default: loop_bus.force_data = 32'(int'($urandom_range(2 ** 16, 0)) - 2 ** 15);
        endcase
      end
      if ($urandom_range(99, 0) < 3) loop_bus.snap_req = 1'b1;
      if ($urandom_range(999, 0) < 3) loop_bus.restart = 1'b1;
      if ($urandom_range(99, 0) < 5) loop_bus.freeze = ~loop_bus.freeze;
      if ($urandom_range(99, 0) < 2) loop_bus.mode = loop_mode_e'($urandom_range(3, 0));
      if ($urandom_range(99, 0) < 2) loop_bus.shift = SHIFT_W'($urandom_range(24, 0));
      if ($urandom_range(99, 0) < 20) loop_bus.read_index = COEF_IDX_W'($urandom_range(15, 0));
      if ($urandom_range(99, 0) < 5) begin
        sample_bus.bw_slicer = Z_W'(int'($urandom_range(200, 0)) - 100);
      end
    end
  endtask

  // Checks
  longint readback [TAPS];
  longint tap_read;

  initial begin
    int unsigned seed;
    seed = SEED;
    sat_seen = 0;
    large_seen = 0;
    bubble_seen = 0;
    void'($urandom(seed));

    eq_bus.valid = 1'b0;
    eq_bus.data = '0;
    sample_bus.bw_slicer = '0;
    cfg_bus.dfe.slicer_level = SLICER_LEVEL_DEF;
    cfg_bus.dfe.large_err_thresh = LARGE_ERR_DEF;
    cfg_bus.dfe.leak_shift = '0;
    cfg_bus.dfe.leak_interval = LEAK_INTERVAL_DEF;
    loop_bus.mode = MODE_HOLD;
    loop_bus.shift = SHIFT_W'(10);
    loop_bus.freeze = 1'b0;
    loop_bus.read_index = '0;
    loop_bus.force_index = '0;
    loop_bus.force_data = '0;
    idle_loop();

    // Reset with traffic on the input, then accept a sample in the first cycle after it
    repeat (4) begin
      @(posedge clk);
      #1;
      drive_symbol();
    end
    rst_n = 1'b1;
    model_live = 1'b1;
    drive_symbol();

    // 1. Fixed random taps, bubbles, random data against the direct form
    loop_bus.mode   = MODE_TRACK;
    loop_bus.freeze = 1'b1;
    for (int k = 0; k < TAPS; k++) begin
      force_tap(k, longint'(int'($urandom_range(2 ** 17, 0))) - 64'sd65536);
    end
    run(3000);

    // 2. Adaptation on random data with every control colliding
    loop_bus.freeze = 1'b0;
    loop_bus.shift = SHIFT_W'(6);
    cfg_bus.dfe.leak_shift = SHIFT_W'(4);
    cfg_bus.dfe.leak_interval = 16'd3;
    random_traffic(12000);

    // 3. Soft reset in mid-traffic, then traffic in the first cycle after it
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    drive_symbol();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle_loop();
    drive_symbol();
    loop_bus.freeze = 1'b0;
    random_traffic(3000);

    // 4. Force against an update of the same tap: the force wins
    loop_bus.mode = MODE_TRACK;
    loop_bus.freeze = 1'b0;
    loop_bus.shift = SHIFT_W'(2);
    cfg_bus.dfe.leak_shift = '0;
    bubble_percent = 0;
    run(8);
    force_tap(4, 12345);
    read_taps(readback);
    if (readback[4] != 12345) fail($sformatf("force test: tap 5 reads %0d", readback[4]));

    // 5. Convergence on a known postcursor set with the default level
    if (!$test$plusargs("no_converge")) begin
      bubble_percent = 3;
      random_data = 1'b0;
      noise_amp = 12;
      channel = '{512, 100, -50, 30, 20, -12, 8, 6, -5, 4, 3, -2, 2};
      cfg_bus.dfe.slicer_level = SLICER_LEVEL_DEF;
      sample_bus.bw_slicer = '0;
      @(posedge clk);
      #1;
      idle_loop();
      drive_symbol();
      loop_bus.restart = 1'b1;
      loop_bus.mode = MODE_TRAIN;
      loop_bus.freeze = 1'b0;
      loop_bus.shift = SHIFT_W'(8);
      run(6000);
      loop_bus.mode  = MODE_TRACK;
      loop_bus.shift = SHIFT_W'(11);
      run(12000);
      read_taps(readback);
      for (int k = 0; k < TAPS; k++) begin
        tap_read = readback[k] >>> DFE_COEF_FRAC;
        if (tap_read - channel[k+1] > 2 || channel[k+1] - tap_read > 2) begin
          fail($sformatf("tap %0d converged to %0d, channel %0d", k + 1, tap_read, channel[k+1]));
        end
      end
    end

    repeat (4) @(posedge clk);
    if (sat_seen == 0 || large_seen == 0 || bubble_seen == 0 || force_clamp_seen == 0 ||
        negative_ties_seen == 0) begin
      fail("stimulus missed a case");
    end
    $display(
        "symbols %0d, bubbles %0d, saturations %0d, clamped forces %0d, large errors %0d, negative ties %0d",
        symbol_count, bubble_seen, sat_seen, force_clamp_seen, large_seen, negative_ties_seen);
    if (errors == 0) begin
      $display("TEST dfe PASS");
      $finish;
    end else begin
      $display("TEST dfe FAIL: %s", first_error);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule

// Unit testbench of the echo canceller: drives its interfaces directly, runs the reference model
// next to it and compares every output in every cycle. The test is chosen with +test=NAME.
module dfy_ec_tb;
  import dfy_pkg::*;

  localparam int unsigned TAPS = EC_TAPS;
  localparam int Ring = 1024;
  localparam int SampleRing = 256;
  localparam int ErrorPath = LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int EchoLen = 128;
  localparam real MaxGain = (16383.0 / 1024.0) * (32767.0 / 16384.0);
  localparam longint CoefMax = (64'sd1 <<< 23) - 1;
  localparam longint CoefMin = -(64'sd1 <<< 23);

  // Residual sources
  typedef enum int {
    RES_ECHO,
    RES_ZERO,
    RES_RANDOM,
    RES_FIXED
  } residual_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sym_t tx_symbol = SYM_ZERO;

  always #5 clk = ~clk;

  dfy_echo_if echo_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  dfy_echo_canceller #(
      .TAPS(TAPS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_symbol(tx_symbol),
      .echo     (echo_bus.ec),
      .err      (err_bus.sink),
      .loop     (loop_bus.unit),
      .timing   (timing_bus.ec),
      .cfg      (cfg_bus.ec_unit)
  );

  // Reference model on the same inputs
  logic signed [SAMPLE_W-1:0] model_estimate;
  logic [WORD_W-1:0] model_read_data;
  logic model_read_known;
  logic model_sat_event;
  logic model_tx_illegal;
  int model_coef[TAPS];
  longint model_tail_gain;
  longint model_tail_state;
  longint model_err_sample;
  logic model_regressor_miss;

  dfy_ec_model #(
      .TAPS(TAPS)
  ) u_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_symbol     (tx_symbol),
      .residual      (echo_bus.residual),
      .err_valid     (err_bus.valid),
      .err_error     (err_bus.error),
      .mode          (loop_bus.mode),
      .shift         (loop_bus.shift),
      .restart       (loop_bus.restart),
      .freeze        (loop_bus.freeze),
      .force_valid   (loop_bus.force_valid),
      .force_index   (loop_bus.force_index),
      .force_data    (loop_bus.force_data),
      .snap_req      (loop_bus.snap_req),
      .read_index    (loop_bus.read_index),
      .role_master   (timing_bus.role_master),
      .slip_fwd      (timing_bus.slip_fwd),
      .slip_bwd      (timing_bus.slip_bwd),
      .bulk_delay    (cfg_bus.ec.bulk_delay),
      .main_pos      (cfg_bus.ffe.main_pos),
      .leak_shift    (cfg_bus.ec.leak_shift),
      .leak_interval (cfg_bus.ec.leak_interval),
      .tail_k1       (cfg_bus.ec.tail_k1),
      .tail_k2       (cfg_bus.ec.tail_k2),
      .tail_add      (cfg_bus.ec.tail_add),
      .tx_active     (cfg_bus.tx_active),
      .estimate      (model_estimate),
      .read_data     (model_read_data),
      .read_known    (model_read_known),
      .sat_event     (model_sat_event),
      .tx_illegal    (model_tx_illegal),
      .coef_out      (model_coef),
      .tail_gain     (model_tail_gain),
      .tail_state    (model_tail_state),
      .err_sample    (model_err_sample),
      .regressor_miss(model_regressor_miss)
  );

  // Test state
  string test_name = "ec";
  logic model_only = 1'b0;
  logic seen_reset = 1'b0;
  longint now = 0;
  int sym_hist[Ring];
  real echo_resp[EchoLen];
  residual_e residual_source = RES_ECHO;
  logic tx_on = 1'b0;
  int tx_constant = 0;
  logic auto_tx_active = 1'b1;
  logic tx_active_forced = 1'b1;
  int tx_active_count = 0;
  int illegal_per_mille = 0;
  real noise_rms = 0.0;
  real far_amp = 0.0;
  int random_residual = 0;
  int fixed_residual = 0;
  real err_gain = 1.0;
  real err_noise_rms = 0.0;
  int bubble_per_mille = 0;
  longint last_bubble = 0;

  // Slicer error stream, one entry per sample; a forward slip's repeated sample is a bubble that
  // the FFE skips, so the cursor of the next p outputs is one sample further back
  int sample_error[SampleRing];
  longint sample_tag[SampleRing];
  longint bubble_tag[SampleRing];
  longint bus_sample[SampleRing];
  logic measure = 1'b0;
  real echo_power = 0.0;
  real residual_power = 0.0;
  longint sat_count = 0;
  longint illegal_sent = 0;
  longint illegal_seen = 0;
  longint checked_cycles = 0;

  // Coupling tail beyond the filter: one pole, from lag tail_lag on
  real tail_pole = 0.0;
  real tail_amp = 0.0;
  real tail_state = 0.0;
  int tail_lag = 0;

  // Direct-form reference with static taps and g, shifted from the first sample of each slip
  logic direct_check = 1'b0;
  longint direct_from = 0;
  longint direct_checked = 0;
  longint direct_hold_until = 0;
  longint direct_held = 0;
  longint direct_w[TAPS];
  longint direct_g = 0;
  longint direct_u = 0;
  longint reset_mark = 0;
  longint shift_at[$];
  int shift_dir[$];

  // Estimates against the direct form of the model's coefficients, within the bound for forces
  // and leak steps (ec_slip_event)
  logic event_check = 1'b0;

  // Every tracking error paired with the sample the stimulus made it from
  logic pair_check = 1'b0;
  longint paired_count = 0;
  logic last_bus_valid = 1'b0;
  int last_read_index = 0;
  longint last_bus_sample = -1;

  // One snapshot and one coefficient read per cycle, all of them every TAPS + 1 cycles
  logic sweep_reads = 1'b0;
  int sweep_index = 0;

  // Echo that moves with the master's slips, as the sampled echo does
  logic echo_follows_slips = 1'b0;
  int echo_offset = 0;
  longint echo_shift_at[$];
  int echo_shift_dir[$];

  function automatic int hist(input longint t);
    return sym_hist[int'(((t%Ring)+Ring)%Ring)];
  endfunction

  function automatic logic is_bubble(input longint sample);
    return sample >= 0 && bubble_tag[int'(sample%SampleRing)] == sample;
  endfunction

  function automatic int clip_signed(input longint v, input int bits);
    longint hi;
    hi = (64'sd1 <<< (bits - 1)) - 1;
    if (v > hi) return int'(hi);
    if (v < -hi - 1) return int'(-hi - 1);
    return int'(v);
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function automatic longint round_real(input real v);
    return longint'($floor(v + 0.5));
  endfunction

  function automatic real echo_at(input longint m);
    real sum;
    sum = 0.0;
    for (int j = 0; j < EchoLen; j++) begin
      if (echo_resp[j] != 0.0) sum += echo_resp[j] * real'(hist(m - j - echo_offset));
    end
    return sum;
  endfunction

  // With +model_only the model stands in for the unit, to check it against the testbench's own
  // references
  function automatic logic signed [SAMPLE_W-1:0] seen_estimate();
    return model_only ? model_estimate : echo_bus.estimate;
  endfunction

  function automatic logic [WORD_W-1:0] seen_read_data();
    return model_only ? model_read_data : loop_bus.read_data;
  endfunction

  // Symbol history as the unit sees it: nothing before the last reset
  function automatic int clean_hist(input longint t);
    return (t <= reset_mark) ? 0 : hist(t);
  endfunction

  // Pole of an EC_TAIL word
  function automatic real tail_pole_of(input logic [31:0] word);
    int  k1;
    int  k2;
    real pole;
    k1 = int'(word[EC_TAIL_K1_LSB+:EC_TAIL_K1_W]);
    k2 = int'(word[EC_TAIL_K2_LSB+:EC_TAIL_K2_W]);
    if (k1 == 0) return 0.0;
    pole = 1.0 - 2.0 ** (-k1);
    if (k2 > k1) pole += word[EC_TAIL_ADD] ? 2.0 ** (-k2) : -(2.0 ** (-k2));
    return pole;
  endfunction

  // Reference tail recursion: one clock of u with the shifted terms rounded toward zero
  function automatic longint tail_step(input longint u, input int symbol);
    int k1;
    int k2;
    longint magnitude;
    longint d1;
    longint d2;
    k1 = int'(cfg_bus.ec.tail_k1);
    k2 = int'(cfg_bus.ec.tail_k2);
    if (k1 == 0) return 0;
    magnitude = (u < 0) ? -u : u;
    d1 = (magnitude + (longint'(1) <<< k1) - 1) >>> k1;
    d2 = (k2 > k1) ? (magnitude >>> k2) : 0;
    if (u < 0) begin
      d1 = -d1;
      d2 = -d2;
    end
    return u - d1 + (cfg_bus.ec.tail_add ? d2 : -d2) + longint'(symbol) * (longint'(1) <<< EC_TAIL_U_FRAC);
  endfunction

  // Direct form of taps w in 1/16 SAMPLE before the output rounding: every tap rounded to the chain
  function automatic longint direct_tap_sum(input longint w[TAPS], input longint target);
    longint sum;
    sum = longint'(1) <<< (EC_CHAIN_FRAC - 1);
    for (int k = 0; k < TAPS; k++) begin
      sum += chain_coef(w[k]) * clean_hist(target - longint'(cfg_bus.ec.bulk_delay) - k);
    end
    return sum;
  endfunction

  // Direct form of the static taps and g, the tail product added before the output rounding
  function automatic int direct_estimate(input longint target);
    longint sum;
    sum = direct_tap_sum(direct_w, target) + tail_product(direct_g, direct_u);
    return clip_signed(sum >>> EC_CHAIN_FRAC, SAMPLE_W);
  endfunction

  // Coefficient as the chain adds it: rounded half up to EC_CHAIN_FRAC fraction bits, saturated
  function automatic longint chain_coef(input longint w);
    longint hi;
    hi = (longint'(1) <<< (EC_CHAIN_W - 1)) - 1;
    w = (w + (longint'(1) <<< (EC_COEF_FRAC - EC_CHAIN_FRAC - 1))) >>> (EC_COEF_FRAC - EC_CHAIN_FRAC);
    return (w > hi) ? hi : (w < -hi - 1) ? -hi - 1 : w;
  endfunction

  // Tail term in 1/16 SAMPLE: u rounded to 4 fraction bits, times g, rounded
  function automatic longint tail_product(input longint g, input longint u);
    longint rounded;
    longint term;
    longint hi;
    rounded = (u + 128) >>> 8;
    term = (g * rounded + 512) >>> 10;
    hi = (longint'(1) <<< 25) - 1;
    return (term > hi) ? hi : (term < -hi - 1) ? -hi - 1 : term;
  endfunction

  task automatic fail(input string why);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, why, now);
    $fatal(1, "%s", why);
  endtask

  // Every cycle: compare with the model, then drive the next cycle
  always @(posedge clk) begin
    longint m;
    real echo_m;
    real error_m;
    real far_m;
    int code;
    int value;
    int slot;
    longint cursor;

    // The test's own reference speaks first, so a failure shows against it
    if (event_check && rst_n) event_estimate_check();

    // Nothing is defined before the first reset edge
    if (!model_only && seen_reset && echo_bus.estimate !== model_estimate) begin
      fail($sformatf("estimate %0d, model expects %0d", echo_bus.estimate, model_estimate));
    end
    if (!model_only && seen_reset && loop_bus.sat_event !== model_sat_event) begin
      fail($sformatf("sat_event %0b, model expects %0b", loop_bus.sat_event, model_sat_event));
    end
    if (!model_only && seen_reset && cfg_bus.tx_illegal !== model_tx_illegal) begin
      fail($sformatf("tx_illegal %0b, model expects %0b", cfg_bus.tx_illegal, model_tx_illegal));
    end
    if (!model_only && seen_reset && model_read_known && loop_bus.read_data !== model_read_data) begin
      fail($sformatf(
           "read_data 0x%0h, model expects 0x%0h (index %0d)",
           loop_bus.read_data,
           model_read_data,
           last_read_index
           ));
    end
    last_read_index = int'(loop_bus.read_index);

    if (seen_reset && model_regressor_miss)
      fail("a tracking regressor of the model is not the symbol of its sample");

    // The model's update of this cycle used the error that was on the bus in the cycle before
    if (pair_check && last_bus_valid) begin
      if (model_err_sample != last_bus_sample) begin
        fail(
            $sformatf(
            "tracking error of sample %0d paired with sample %0d", last_bus_sample, model_err_sample
            ));
      end
      paired_count++;
    end
    last_bus_valid = rst_n && err_bus.valid &&
        (loop_bus.mode == MODE_TRACK || loop_bus.mode == MODE_TRACK_FD);
    last_bus_sample = bus_sample[int'(now%SampleRing)];

    if (!rst_n) seen_reset = 1'b1;
    if (rst_n) checked_cycles++;
    if (rst_n && timing_bus.role_master && (timing_bus.slip_fwd != timing_bus.slip_bwd)) begin
      shift_at.push_back(now + LAT_AFE_NOMINAL);
      shift_dir.push_back(timing_bus.slip_fwd ? 1 : -1);
      echo_shift_at.push_back(now + LAT_AFE_NOMINAL);
      echo_shift_dir.push_back(timing_bus.slip_fwd ? 1 : -1);
    end
    // The front end drops the repeated sample of a forward slip whatever the role
    if (rst_n && timing_bus.slip_fwd) begin
      bubble_tag[int'((now+LAT_AFE_NOMINAL)%SampleRing)] = now + LAT_AFE_NOMINAL;
    end
    if (rst_n && loop_bus.sat_event) sat_count++;
    if (rst_n && cfg_bus.tx_illegal) illegal_seen++;

    // Direct form with the static taps and g of a test, for the sample whose estimate ends now
    if (!rst_n) begin
      reset_mark = now;
      direct_u   = 0;
    end else begin
      longint target;
      int expected;
      target   = now - LAT_FE_ECHO;
      direct_u = tail_step(direct_u, clean_hist(target - longint'(cfg_bus.ec.bulk_delay) - TAPS));
      while (shift_at.size() > 0 && shift_at[0] <= target) begin
        if (shift_dir[0] > 0) begin
          for (int k = TAPS - 1; k > 0; k--) direct_w[k] = direct_w[k-1];
          direct_w[0] = 0;
        end else begin
          for (int k = 0; k < TAPS - 1; k++) direct_w[k] = direct_w[k+1];
          direct_w[TAPS-1] = direct_g;
        end
        void'(shift_at.pop_front());
        void'(shift_dir.pop_front());
      end
      if (direct_check && target >= direct_from && target < direct_hold_until) begin
        direct_held++;
      end else if (direct_check && target >= direct_from) begin
        expected = direct_estimate(target);
        if (int'(seen_estimate()) != expected) begin
          fail($sformatf(
               "estimate %0d, direct form %0d for sample %0d", seen_estimate(), expected, target));
        end
        direct_checked++;
      end
    end

    now++;

    // Transmit symbol of the new cycle
    value = 0;
    code  = SYM_ZERO;
    if (tx_on) begin
      value = (tx_constant != 0) ? tx_constant : int'($urandom_range(2)) - 1;
      code  = (value > 0) ? SYM_POS : (value < 0) ? SYM_NEG : SYM_ZERO;
      if (value == 0 && illegal_per_mille > 0 && $urandom_range(999) < illegal_per_mille) begin
        code = SYM_ILLEGAL;
        illegal_sent++;
      end
    end
    sym_hist[int'(now%Ring)] = value;
    tx_symbol <= sym_t'(code);

    // Local transmit activity as the sequencer reports it
    if (value != 0) tx_active_count = TX_ACTIVE_WINDOW;
    else if (tx_active_count > 0) tx_active_count--;
    cfg_bus.tx_active <= auto_tx_active ? (tx_active_count != 0) : tx_active_forced;

    // Residual r[m] in cycle m + 3, from the estimate of the cycle that just ended
    m = now - LAT_FE_RESIDUAL;
    while (echo_shift_at.size() > 0 && echo_shift_at[0] <= m) begin
      if (echo_follows_slips) echo_offset += echo_shift_dir[0];
      void'(echo_shift_at.pop_front());
      void'(echo_shift_dir.pop_front());
    end
    echo_m = echo_at(m);
    tail_state = tail_pole * tail_state + real'(hist(m - tail_lag - echo_offset));
    echo_m += tail_amp * tail_state;
    error_m = echo_m - real'(model_estimate);
    case (residual_source)
      RES_ZERO:  echo_bus.residual <= '0;
      RES_FIXED: echo_bus.residual <= SAMPLE_W'(fixed_residual);
      RES_RANDOM: begin
        echo_bus.residual <= SAMPLE_W'(int'($urandom_range(2 * random_residual)) - random_residual);
      end
      default: begin
        // The far end draws its symbol only while it is on, so other tests keep their random stream
        far_m = (far_amp != 0.0) ? far_amp * real'(int'($urandom_range(2)) - 1) : 0.0;
        echo_bus.residual <= SAMPLE_W'(clip_signed(
            round_real(error_m + noise_rms * gaussian() + far_m), SAMPLE_W
        ));
      end
    endcase
    if (measure) begin
      echo_power += echo_m * echo_m;
      residual_power += error_m * error_m;
    end

    // Slicer error of the same sample, and the error on the bus in the new cycle: the FFE output
    // behind it has sample now - ErrorPath as its newest and decides the sample p valid ones older
    slot = int'(m % SampleRing);
    sample_error[slot] =
        clip_signed(round_real(err_gain * error_m + err_noise_rms * gaussian()), ERR_W);
    sample_tag[slot] = m;

    // Extra bubbles without a slip, as far apart as forward slips are
    if (bubble_per_mille > 0 && m - last_bubble >= 128 && $urandom_range(
            999
        ) < bubble_per_mille) begin
      bubble_tag[slot] = m;
      last_bubble = m;
    end
    cursor = now - ErrorPath;
    if (is_bubble(cursor)) begin
      cursor = -1;
    end else begin
      for (int valid_seen = 0; valid_seen < int'(cfg_bus.ffe.main_pos);) begin
        cursor--;
        if (!is_bubble(cursor)) valid_seen++;
      end
      if (cursor < 0 || sample_tag[int'(cursor%SampleRing)] != cursor) cursor = -1;
    end
    bus_sample[int'(now%SampleRing)] = cursor;
    err_bus.valid <= cursor >= 0;
    err_bus.error <= (cursor >= 0) ? ERR_W'(sample_error[int'(cursor%SampleRing)]) : '0;
    err_bus.decision <= SYM_ZERO;
    err_bus.slicer_in <= '0;
  end

  always @(negedge clk) begin
    if (sweep_reads) begin
      loop_bus.snap_req = 1'b1;
      loop_bus.read_index = COEF_IDX_W'((sweep_index < TAPS) ? sweep_index : EC_TAIL_INDEX);
      sweep_index = (sweep_index + 1) % (TAPS + 1);
    end
  end

  // Helpers
  // Tasks drive at the falling edge, so every input is settled for the next rising edge
  task automatic tick(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  task automatic set_mode(input loop_mode_e mode, input int shift);
    loop_bus.mode  = mode;
    loop_bus.shift = SHIFT_W'(shift);
  endtask

  task automatic set_leak(input int shift, input int interval);
    cfg_bus.ec.leak_shift = SHIFT_W'(shift);
    cfg_bus.ec.leak_interval = 16'(interval);
  endtask

  // EC_TAIL register word into the configuration fields
  task automatic set_tail(input logic [31:0] word);
    cfg_bus.ec.tail_k1  = word[EC_TAIL_K1_LSB+:EC_TAIL_K1_W];
    cfg_bus.ec.tail_k2  = word[EC_TAIL_K2_LSB+:EC_TAIL_K2_W];
    cfg_bus.ec.tail_add = word[EC_TAIL_ADD];
  endtask

  task automatic force_tap(input int index, input longint value);
    loop_bus.force_valid = 1'b1;
    loop_bus.force_index = COEF_IDX_W'(index);
    loop_bus.force_data  = WORD_W'(value);
    tick(1);
    loop_bus.force_valid = 1'b0;
  endtask

  task automatic restart_pulse();
    loop_bus.restart = 1'b1;
    tick(1);
    loop_bus.restart = 1'b0;
  endtask

  task automatic slip(input bit forward);
    if (forward) timing_bus.slip_fwd = 1'b1;
    else timing_bus.slip_bwd = 1'b1;
    tick(1);
    timing_bus.slip_fwd = 1'b0;
    timing_bus.slip_bwd = 1'b0;
  endtask

  // Snapshot request, then one read per tap; the model checks every word as it arrives
  task automatic read_taps(output longint values[TAPS]);
    loop_bus.snap_req = 1'b1;
    tick(1);
    loop_bus.snap_req   = 1'b0;
    loop_bus.read_index = '0;
    for (int k = 0; k < TAPS; k++) begin
      tick(1);
      values[k] = longint'($signed(seen_read_data()));
      if (k + 1 < TAPS) loop_bus.read_index = COEF_IDX_W'(k + 1);
    end
  endtask

  task automatic read_tail(output longint value);
    loop_bus.snap_req = 1'b1;
    tick(1);
    loop_bus.snap_req   = 1'b0;
    loop_bus.read_index = COEF_IDX_W'(EC_TAIL_INDEX);
    tick(2);
    value = longint'($signed(seen_read_data()));
  endtask

  task automatic expect_taps_equal(input longint a[TAPS], input longint b[TAPS], input string what);
    for (int k = 0; k < TAPS; k++) begin
      if (a[k] != b[k]) fail($sformatf("%s: tap %0d %0d then %0d", what, k, a[k], b[k]));
    end
  endtask

  function automatic real tap_error_db();
    real err;
    real ref_power;
    err = 0.0;
    ref_power = 0.0;
    for (int k = 0; k < TAPS; k++) begin
      real target;
      target = echo_resp[int'(cfg_bus.ec.bulk_delay)+k];
      err += (real'(model_coef[k]) / 1024.0 - target) ** 2;
      ref_power += target * target;
    end
    return 10.0 * $log10(err / ref_power);
  endfunction

  task automatic start_measure();
    echo_power = 0.0;
    residual_power = 0.0;
    measure = 1'b1;
  endtask

  function automatic real erle_db();
    return 10.0 * $log10(echo_power / residual_power);
  endfunction

  // Echo response by delay in cycles from tx_symbol to the adc sample: head at delay 3, a short
  // main lobe, two reflections and a slow tail that ends inside the 80 taps
  task automatic load_echo(input real scale);
    for (int j = 0; j < EchoLen; j++) echo_resp[j] = 0.0;
    echo_resp[3] = 60.0;
    echo_resp[4] = 700.0;
    echo_resp[5] = -300.0;
    echo_resp[6] = 150.0;
    echo_resp[7] = -80.0;
    for (int j = 8; j <= 81; j++) echo_resp[j] = -120.0 * $exp(-real'(j - 8) / 25.0);
    echo_resp[30] += 90.0;
    echo_resp[55] -= 60.0;
    for (int j = 0; j < EchoLen; j++) echo_resp[j] *= scale;
  endtask

  // High-pass coupling at corner_hz on top of load_echo: the part inside the taps goes into the
  // response, the part from the first lag past the taps runs as a recursion. Its power past the
  // taps is tail_db against the main echo.
  task automatic load_hp_echo(input real corner_hz, input real tail_db);
    real main_power;
    real head;
    load_echo(1.0);
    main_power = 0.0;
    for (int j = 0; j < EchoLen; j++) main_power += echo_resp[j] * echo_resp[j];
    tail_lag = int'(cfg_bus.ec.bulk_delay) + TAPS;
    tail_pole = $exp(-6.283185307179586 * corner_hz * 15.0e-9);
    tail_amp = -$sqrt(main_power * 10.0 ** (tail_db / 10.0) * (1.0 - tail_pole * tail_pole));
    head = tail_amp / (tail_pole ** (tail_lag - 3));
    for (int j = 3; j < tail_lag; j++) echo_resp[j] += head * tail_pole ** (j - 3);
    for (int j = tail_lag; j < EchoLen; j++) echo_resp[j] = 0.0;
    tail_state = 0.0;
  endtask

  task automatic clear_hp_echo();
    tail_pole  = 0.0;
    tail_amp   = 0.0;
    tail_state = 0.0;
    load_echo(1.0);
  endtask

  task automatic init_inputs();
    loop_bus.mode = MODE_HOLD;
    loop_bus.shift = '0;
    loop_bus.restart = 1'b0;
    loop_bus.freeze = 1'b0;
    loop_bus.force_valid = 1'b0;
    loop_bus.force_index = '0;
    loop_bus.force_data = '0;
    loop_bus.snap_req = 1'b0;
    loop_bus.read_index = '0;
    timing_bus.role_master = 1'b1;
    timing_bus.slip_fwd = 1'b0;
    timing_bus.slip_bwd = 1'b0;
    timing_bus.mode = MODE_HOLD;
    timing_bus.kp_shift = '0;
    timing_bus.ki_shift = '0;
    timing_bus.clear_int = 1'b0;
    timing_bus.cold_start = 1'b0;
    timing_bus.freeze = 1'b0;
    cfg_bus.ec.bulk_delay = EC_BULK_DEF;
    cfg_bus.ec.leak_shift = LEAK_SHIFT_DEF;
    cfg_bus.ec.leak_interval = LEAK_INTERVAL_DEF;
    cfg_bus.ec.tail_k1 = '0;
    cfg_bus.ec.tail_k2 = '0;
    cfg_bus.ec.tail_add = 1'b0;
    cfg_bus.ffe.main_pos = FFE_MAIN_POS_DEF;
    cfg_bus.ffe.main_value = FFE_MAIN_VALUE_DEF;
    cfg_bus.ffe.leak_shift = '0;
    cfg_bus.ffe.leak_interval = '0;
    echo_bus.residual = '0;
    err_bus.valid = 1'b0;
    err_bus.error = '0;
    err_bus.decision = SYM_ZERO;
    err_bus.slicer_in = '0;
    for (int i = 0; i < Ring; i++) sym_hist[i] = 0;
    for (int i = 0; i < SampleRing; i++) begin
      sample_error[i] = 0;
      sample_tag[i]   = -1;
      bubble_tag[i]   = -1;
      bus_sample[i]   = -1;
    end
  endtask

  `include "dfy_ec_tests.svh"

  initial begin
    int seed;
    string test_kind;
    // +name labels the verdict of a run, so runs of one test with other seeds count apart
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "ec_train";
    test_name = test_kind;
    void'($value$plusargs("name=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    model_only = $test$plusargs("model_only");
    void'($urandom(seed));
    load_echo(1.0);
    init_inputs();
    tick(1);
    apply_reset(4);
    tick(2);
    case (test_kind)
      "ec_train": test_train();
      "ec_track": test_track();
      "ec_slip": test_slip();
      "ec_leak": test_leak();
      "ec_freeze": test_freeze();
      "ec_tx_off": test_tx_off();
      "ec_force": test_force();
      "ec_snapshot": test_snapshot();
      "ec_reset": test_reset();
      "ec_slip_overlap": test_slip_overlap();
      "ec_slip_walk": test_slip_walk();
      "ec_tail": test_tail();
      "ec_tail_decay": test_tail_decay();
      "ec_tail_outlier": test_tail_outlier();
      "ec_track_slip": test_track_slip();
      "ec_leak_track": test_leak_track();
      "ec_slip_random": test_slip_random();
      "ec_slip_event": test_slip_event();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("TEST %s PASS (%0d cycles checked against the model)", test_name, checked_cycles);
    $finish;
  end

endmodule

// Echo canceller: an 80-tap transposed filter on the transmit symbols behind a fixed bulk delay
// and a one-pole tail section past the last tap, adapted by delayed LMS from the echo residual
// (training) or the slicer error (tracking). Here we keep the symbol history that feeds the
// filter, the tail and both regressor windows, count the bubbles that forward slips leave in the
// error stream, scale the error by the gear's step, time the leakage, gate adaptation on freeze,
// mode and local transmit activity, and delay the master slips to the first sample taken at the
// new code, where the chain and the coefficients shift by one tap together.
module dfy_echo_canceller
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input logic              clk,
    input logic              rst_n,
    input sym_t              tx_symbol,
          dfy_echo_if.ec     echo,
          dfy_err_if.sink    err,
          dfy_loop_if.unit   loop,
          dfy_timing_if.ec   timing,
          dfy_cfg_if.ec_unit cfg
);

  localparam int unsigned BULK_LINE = (1 << EC_BULK_W) - 1;
  localparam int unsigned LEAK_CNT_W = LEAK_INTERVAL_W;

  // Error arrival after the adc sample, training and tracking (plus the FFE main-tap position)
  localparam int unsigned TRAIN_DELAY = LAT_FE_RESIDUAL;
  localparam int unsigned TRACK_DELAY_BASE = LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned MAIN_POS_MAX = (1 << FFE_POS_W) - 1;

  // history_q[i] holds s[c-1-bulk-i]; it feeds the filter (i = 0), the tail (i = TAPS - 4), the
  // slip correction (i = TAPS - 1 and TAPS), the training regressors (i = k + TRAIN_DELAY) and
  // the tracking window (i = TRACK_DELAY_BASE + main_pos - 1)
  localparam int unsigned HISTORY_LEN = (TAPS + TRAIN_DELAY > TRACK_DELAY_BASE + MAIN_POS_MAX) ?
      TAPS + TRAIN_DELAY : TRACK_DELAY_BASE + MAIN_POS_MAX;

  // A slip acts on the estimate of the first sample taken at the new code
  localparam int unsigned SLIP_DELAY = LAT_AFE_NOMINAL + LAT_FE_ECHO - 2;

  localparam int unsigned ERROR_W = (ERR_W > SAMPLE_W) ? ERR_W : SAMPLE_W;
  localparam int unsigned STEP_W = ERROR_W + EC_COEF_FRAC + 1;

  if (SLIP_DELAY < 1) begin : g_slip_check
    $error("dfy_echo_canceller expects the slip to reach it at least one cycle early");
  end

  // Transmit symbol: illegal code counts as zero
  sym_t tx_clean;
  logic tx_illegal_q;

  assign tx_clean = (tx_symbol == SYM_ILLEGAL) ? SYM_ZERO : tx_symbol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_illegal_q <= 1'b0;
    end else begin
      tx_illegal_q <= tx_symbol == SYM_ILLEGAL;
    end
  end

  assign cfg.tx_illegal = tx_illegal_q;

  // Bulk delay line and the delayed symbol history
  sym_t tx_line_q[BULK_LINE];
  sym_t history_q[HISTORY_LEN];
  sym_t bulk_symbol;

  assign bulk_symbol = (cfg.ec.bulk_delay == '0) ? tx_clean : tx_line_q[cfg.ec.bulk_delay-1'b1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < BULK_LINE; i++) tx_line_q[i] <= SYM_ZERO;
      for (int i = 0; i < HISTORY_LEN; i++) history_q[i] <= SYM_ZERO;
    end else begin
      tx_line_q[0] <= tx_clean;
      for (int i = 1; i < BULK_LINE; i++) tx_line_q[i] <= tx_line_q[i-1];
      history_q[0] <= bulk_symbol;
      for (int i = 1; i < HISTORY_LEN; i++) history_q[i] <= history_q[i-1];
    end
  end

  // Tracking regressor window, aligned to the FFE main-tap cursor, one entry longer for a bubble
  sym_t track_q[TAPS+1];
  localparam int unsigned HISTORY_IDX_W = $clog2(HISTORY_LEN);
  logic [HISTORY_IDX_W-1:0] track_tap;

  assign track_tap = HISTORY_IDX_W'(TRACK_DELAY_BASE - 1) + HISTORY_IDX_W'(cfg.ffe.main_pos);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k <= TAPS; k++) track_q[k] <= SYM_ZERO;
    end else begin
      track_q[0] <= history_q[track_tap];
      for (int k = 1; k <= TAPS; k++) track_q[k] <= track_q[k-1];
    end
  end

  // Bubble record. The error stream carries one invalid cycle for every sample dropped at a
  // forward slip, and each valid error remembers whether one came right before it. A bubble among
  // the samples from the main tap to the newest moves the error's sample one symbol back.
  localparam int unsigned BUBBLE_LEN = MAIN_POS_MAX - 1;
  logic valid_prev_q;
  logic [BUBBLE_LEN-1:0] bubble_q;
  logic [BUBBLE_LEN-1:0] bubble_span;
  logic bubble;
  logic step_bubble_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_prev_q <= 1'b0;
      bubble_q <= '0;
    end else begin
      valid_prev_q <= err.valid;
      if (err.valid) bubble_q <= {bubble_q[BUBBLE_LEN-2:0], !valid_prev_q};
    end
  end

  always_comb begin
    for (int j = 0; j < BUBBLE_LEN; j++) begin
      bubble_span[j] = bubble_q[j] && (j + 2 <= int'(cfg.ffe.main_pos));
    end
  end

  assign bubble = (cfg.ffe.main_pos != '0) && (!valid_prev_q || (|bubble_span));

  // Error selection and step scaling
  logic train_mode;
  logic track_mode;
  logic signed [ERROR_W-1:0] error_in;
  logic signed [STEP_W-1:0] step;
  logic unused_step_sign;
  logic signed [EC_COEF_W-1:0] step_kept;
  logic signed [EC_COEF_W-1:0] step_q;
  logic step_valid;
  logic step_valid_q;
  logic step_train_q;

  assign train_mode = loop.mode == MODE_TRAIN;
  assign track_mode = (loop.mode == MODE_TRACK) || (loop.mode == MODE_TRACK_FD);
  assign error_in   = train_mode ? ERROR_W'(echo.residual) : ERROR_W'(err.error);
  assign step_valid = train_mode || (track_mode && err.valid);

  dfy_loop_step #(
      .IN_W     (ERROR_W),
      .PRE_SHIFT(EC_COEF_FRAC)
  ) u_step (
      .value(error_in),
      .shift(loop.shift),
      .step (step)
  );

  // A step fits EC_COEF_W bits at every shift, and the scaler's top bit only repeats the sign
  assign {unused_step_sign, step_kept} = step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q        <= '0;
      step_valid_q  <= 1'b0;
      step_train_q  <= 1'b0;
      step_bubble_q <= 1'b0;
    end else begin
      step_q        <= step_kept;
      step_valid_q  <= step_valid;
      step_train_q  <= train_mode;
      step_bubble_q <= bubble;
    end
  end

  // Adaptation gate: a mode other than HOLD, no freeze, local transmitter active
  logic adapt_en;
  logic update_en;

  assign adapt_en  = (loop.mode != MODE_HOLD) && !loop.freeze && cfg.tx_active;
  assign update_en = adapt_en && step_valid_q;

  // Leakage timer: counts adaptation cycles down to zero, a leak step at zero leaks one tap.
  // A down-counter keeps the step decision to a zero test ahead of every tap's adder.
  logic [LEAK_CNT_W-1:0] leak_count_q;
  logic leak_due;
  logic leak_step;

  assign leak_due  = leak_count_q == '0;
  assign leak_step = adapt_en && leak_due && (cfg.ec.leak_shift != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || loop.restart) begin
      leak_count_q <= '0;
    end else if (adapt_en) begin
      if (!leak_due) begin
        leak_count_q <= leak_count_q - 1'b1;
      end else if (cfg.ec.leak_interval != '0) begin
        leak_count_q <= cfg.ec.leak_interval - 1'b1;
      end
    end
  end

  // Slip delay, master only; opposite slips in one cycle cancel
  logic slip_fwd_q[SLIP_DELAY];
  logic slip_bwd_q[SLIP_DELAY];
  logic shift_fwd;
  logic shift_bwd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLIP_DELAY; i++) begin
        slip_fwd_q[i] <= 1'b0;
        slip_bwd_q[i] <= 1'b0;
      end
    end else begin
      slip_fwd_q[0] <= timing.role_master && timing.slip_fwd && !timing.slip_bwd;
      slip_bwd_q[0] <= timing.role_master && timing.slip_bwd && !timing.slip_fwd;
      for (int i = 1; i < SLIP_DELAY; i++) begin
        slip_fwd_q[i] <= slip_fwd_q[i-1];
        slip_bwd_q[i] <= slip_bwd_q[i-1];
      end
    end
  end

  assign shift_fwd = slip_fwd_q[SLIP_DELAY-1];
  assign shift_bwd = slip_bwd_q[SLIP_DELAY-1];

  // Regressors: training from the history, tracking from its own window
  sym_t regressor[TAPS];

  for (genvar k = 0; k < TAPS; k++) begin : g_regressor
    assign regressor[k] = step_train_q ? history_q[k+TRAIN_DELAY] :
        step_bubble_q ? track_q[k+1] : track_q[k];
  end

  // Force value, clamped to the accumulator. Only a force that lands on a tap or on g counts as
  // a saturation.
  logic signed [EC_COEF_W-1:0] force_value;
  logic force_clamped;
  logic force_gain;
  logic force_applied;
  logic force_sat_q;

  dfy_force_clamp #(
      .ACC_W(EC_COEF_W)
  ) u_force_clamp (
      .force_data(loop.force_data),
      .value     (force_value),
      .clamped   (force_clamped)
  );

  assign force_gain = loop.force_valid && (32'(loop.force_index) == EC_TAIL_INDEX);
  assign force_applied = force_gain || (loop.force_valid && (32'(loop.force_index) < TAPS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_sat_q <= 1'b0;
    end else begin
      force_sat_q <= force_applied && force_clamped;
    end
  end

  // Coefficients, tail section, slip correction and filter
  localparam int unsigned TAIL_W = 26;
  localparam int unsigned FIX_W = EC_CHAIN_W + 2;
  logic signed [EC_COEF_W-1:0] coef[TAPS];
  logic signed [EC_CHAIN_W-1:0] gain_round;
  logic signed [EC_CHAIN_W-1:0] last_round_next;
  logic signed [EC_COEF_W-1:0] gain;
  logic signed [EC_COEF_W-1:0] gain_kept;
  logic gain_sat;
  logic signed [EC_COEF_W-1:0] gain_shadow;
  logic signed [EC_COEF_W-1:0] leak_amount;
  logic leak_gain;
  logic signed [TAIL_W-1:0] tail_term;
  logic signed [FIX_W-1:0] correction;
  logic coef_sat_q;
  logic gain_sat_q;
  logic estimate_sat_q;

  dfy_ec_coef_bank #(
      .TAPS(TAPS)
  ) u_coef_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step_q),
      .regressor    (regressor),
      .update_en    (update_en),
      .leak_step    (leak_step),
      .leak_shift   (cfg.ec.leak_shift),
      .restart      (loop.restart),
      .shift_fwd    (shift_fwd),
      .shift_bwd    (shift_bwd),
      .force_valid  (loop.force_valid),
      .force_index  (loop.force_index),
      .force_value  (force_value),
      .snap_req     (loop.snap_req),
      .read_index   (loop.read_index),
      .gain         (gain),
      .gain_kept    (gain_kept),
      .gain_sat     (gain_sat),
      .gain_shadow  (gain_shadow),
      .leak_gain    (leak_gain),
      .leak_amount_q(leak_amount),
      .coef         (coef),
      .read_data    (loop.read_data),
      .coef_sat_q   (coef_sat_q)
  );

  dfy_ec_tail #(
      .TAIL_W (TAIL_W),
      .ERROR_W(ERROR_W)
  ) u_tail (
      .clk        (clk),
      .rst_n      (rst_n),
      .k1         (cfg.ec.tail_k1),
      .k2         (cfg.ec.tail_k2),
      .add        (cfg.ec.tail_add),
      .symbol     (history_q[TAPS-4]),
      .tail_term  (tail_term),
      .error      (error_in),
      .error_valid(step_valid),
      .train      (train_mode),
      .main_pos   (cfg.ffe.main_pos),
      .bubble     (bubble),
      .shift      (loop.shift),
      .adapt_en   (adapt_en),
      .leak_here  (leak_gain),
      .leak_amount(leak_amount),
      .restart    (loop.restart),
      .force_valid(force_gain),
      .force_value(force_value),
      .snap_req   (loop.snap_req),
      .gain       (gain),
      .gain_kept  (gain_kept),
      .gain_round (gain_round),
      .gain_sat   (gain_sat),
      .gain_shadow(gain_shadow),
      .gain_sat_q (gain_sat_q)
  );

  // New tap 79 of a backward slip in the chain's format: a force of the last tap, or g
  assign last_round_next = (loop.force_valid && (32'(loop.force_index) == TAPS - 1)) ?
      ec_chain_round(force_value) : gain_round;

  dfy_ec_correction #(
      .TAPS (TAPS),
      .FIX_W(FIX_W)
  ) u_correction (
      .clk            (clk),
      .rst_n          (rst_n),
      .shift_fwd      (shift_fwd),
      .shift_bwd      (shift_bwd),
      .coef_event     (loop.force_valid || loop.restart || leak_step),
      .last_tap       (coef[TAPS-1]),
      .last_round_next(last_round_next),
      .symbol_inner   (history_q[TAPS-1]),
      .symbol_outer   (history_q[TAPS]),
      .correction     (correction)
  );

  dfy_ec_chain #(
      .TAPS  (TAPS),
      .TAIL_W(TAIL_W),
      .FIX_W (FIX_W)
  ) u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .symbol        (history_q[0]),
      .coef          (coef),
      .tail_term     (tail_term),
      .correction    (correction),
      .shift_fwd     (shift_fwd),
      .shift_bwd     (shift_bwd),
      .estimate      (echo.estimate),
      .estimate_sat_q(estimate_sat_q)
  );

  // Saturation event, in the cycle after the saturating add; every flag comes from a flop
  assign loop.sat_event = coef_sat_q || gain_sat_q || force_sat_q || estimate_sat_q;

endmodule

// Assertions for the echo canceller
module dfy_echo_canceller_chk
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS,
    parameter int unsigned SUM_W = EC_COEF_W + $clog2(TAPS + 1),
    parameter int unsigned TAP_IDX_W = $clog2(TAPS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input sym_t                         tx_symbol,
    input logic signed [  SAMPLE_W-1:0] estimate,
    input loop_mode_e                   mode,
    input logic                         freeze,
    input logic                         restart,
    input logic                         force_valid,
    input logic        [COEF_IDX_W-1:0] force_index,
    input logic        [    WORD_W-1:0] force_data,
    input logic                         snap_req,
    input logic        [COEF_IDX_W-1:0] read_index,
    input logic        [    WORD_W-1:0] read_data,
    input logic                         sat_event,
    input logic                         tx_active,
    input logic                         tx_illegal,
    input logic        [ EC_BULK_W-1:0] bulk_delay,
    input logic        [ FFE_POS_W-1:0] main_pos,
    input logic        [   SHIFT_W-1:0] leak_shift,
    input logic                         role_master,
    input logic                         slip_fwd,
    input logic                         slip_bwd,
    input logic signed [ EC_COEF_W-1:0] coef       [    TAPS],
    input logic signed [     SUM_W-1:0] partial    [1:TAPS-1],
    input logic signed [ EC_COEF_W-1:0] step,
    input logic                         step_train,
    input sym_t                         regressor  [    TAPS],
    input logic                         update_en,
    input logic                         leak_step,
    input logic        [ TAP_IDX_W-1:0] leak_ptr,
    input logic signed [ EC_COEF_W-1:0] leak_amount,
    input logic                         shift_fwd,
    input logic                         shift_bwd
);

  localparam int unsigned BULK_MAX = (1 << EC_BULK_W) - 1;
  localparam int unsigned TRACK_DELAY_MAX = LAT_FE + LAT_FFE_PIPE + (1 << FFE_POS_W) - 1 + LAT_DFE;
  localparam int unsigned TX_HIST = BULK_MAX + TRACK_DELAY_MAX + TAPS + 1;
  localparam longint CoefMax = (64'sd1 <<< (EC_COEF_W - 1)) - 1;
  localparam longint CoefMin = -CoefMax - 1;
  localparam longint SampleMax = (64'sd1 <<< (SAMPLE_W - 1)) - 1;
  localparam longint SampleMin = -SampleMax - 1;
  localparam longint Round = 64'sd1 <<< (EC_COEF_FRAC - 1);

  function automatic sym_t clean(input sym_t symbol);
    return (symbol == SYM_ILLEGAL) ? SYM_ZERO : symbol;
  endfunction

  function automatic longint signed_term(input longint value, input sym_t symbol);
    case (symbol)
      SYM_POS: return value;
      SYM_NEG: return -value;
      default: return 0;
    endcase
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Own transmit history: tx_hist_q[j] holds s[c-1-j]
  sym_t tx_hist_q[TX_HIST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < TX_HIST; j++) tx_hist_q[j] <= SYM_ZERO;
    end else begin
      tx_hist_q[0] <= clean(tx_symbol);
      for (int j = 1; j < TX_HIST; j++) tx_hist_q[j] <= tx_hist_q[j-1];
    end
  end

  // Expected coefficient after this cycle's update and leakage, in wide arithmetic
  longint expected[TAPS];
  logic [TAPS-1:0] out_of_range;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      longint raw;
      raw = longint'(coef[k]);
      if (leak_step && leak_ptr == TAP_IDX_W'(k)) begin
        raw -= longint'(leak_amount);
      end else if (update_en) begin
        raw += signed_term(longint'(step), regressor[k]);
      end
      out_of_range[k] = (raw > CoefMax) || (raw < CoefMin);
      expected[k] = clamp(raw, CoefMin, CoefMax);
    end
  end

  // Coefficient arithmetic: saturates, never wraps
  for (genvar k = 0; k < TAPS; k++) begin : g_coef
    logic   plain_q;
    longint expected_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        plain_q <= 1'b0;
        expected_q <= 0;
      end else begin
        plain_q <= !(force_valid && force_index == COEF_IDX_W'(k)) && !restart && !shift_fwd &&
            !shift_bwd;
        expected_q <= expected[k];
      end
    end

    a_coef_saturates :
    assert property (@(posedge clk) disable iff (!rst_n) plain_q |-> longint'(coef[k]) == expected_q);
  end

  a_sat_event_on_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) |out_of_range |=> sat_event);

  // Partial sums stay within the range their taps can reach, so none can wrap
  for (genvar k = 1; k < TAPS; k++) begin : g_partial
    localparam longint Reach = (longint'(TAPS) - longint'(k)) <<< (EC_COEF_W - 1);

    a_partial_sum_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        longint'(partial[k]) - Round <= Reach && longint'(partial[k]) - Round >= -Reach);
  end

  // Pure cycles: coefficients unchanged except by a slip shift
  logic signed [EC_COEF_W-1:0] coef_prev_q[TAPS];
  logic shift_fwd_prev_q;
  logic shift_bwd_prev_q;
  logic [EC_BULK_W-1:0] bulk_prev_q;
  logic only_shifted;
  int unsigned quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) coef_prev_q[k] <= '0;
      shift_fwd_prev_q <= 1'b0;
      shift_bwd_prev_q <= 1'b0;
      bulk_prev_q <= '0;
    end else begin
      for (int k = 0; k < TAPS; k++) coef_prev_q[k] <= coef[k];
      shift_fwd_prev_q <= shift_fwd;
      shift_bwd_prev_q <= shift_bwd;
      bulk_prev_q <= bulk_delay;
    end
  end

  always_comb begin
    only_shifted = bulk_prev_q == bulk_delay;
    for (int k = 0; k < TAPS; k++) begin
      logic signed [EC_COEF_W-1:0] shifted;
      if (shift_fwd_prev_q) begin
        shifted = (k == 0) ? '0 : coef_prev_q[k-1];
      end else if (shift_bwd_prev_q) begin
        shifted = (k == TAPS - 1) ? '0 : coef_prev_q[k+1];
      end else begin
        shifted = coef_prev_q[k];
      end
      if (coef[k] != shifted) only_shifted = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= 0;
    end else if (!only_shifted) begin
      quiet_q <= 0;
    end else if (quiet_q < TAPS) begin
      quiet_q <= quiet_q + 1;
    end
  end

  // Estimate against the direct form of the coefficients held one cycle earlier, whenever they
  // were constant (up to slip shifts) while the sample's taps were summed
  longint direct_sum;
  logic signed [SAMPLE_W-1:0] direct_q;
  logic direct_valid_q;

  always_comb begin
    direct_sum = Round;
    for (int k = 0; k < TAPS; k++) begin
      direct_sum += signed_term(longint'(coef[k]), tx_hist_q[int'(bulk_delay)+LAT_FE_ECHO-2+k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_q <= '0;
      direct_valid_q <= 1'b0;
    end else begin
      direct_q <= SAMPLE_W'(clamp(direct_sum >>> EC_COEF_FRAC, SampleMin, SampleMax));
      direct_valid_q <= only_shifted && quiet_q >= TAPS - 1;
    end
  end

  a_estimate_direct_form :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid_q |-> estimate == direct_q);

  // Regressor alignment to the error's adc sample, for a bulk delay and main tap held long enough
  int unsigned stable_q;
  logic [FFE_POS_W-1:0] main_pos_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stable_q <= 0;
      main_pos_prev_q <= '0;
    end else begin
      main_pos_prev_q <= main_pos;
      if (bulk_prev_q != bulk_delay || main_pos_prev_q != main_pos) begin
        stable_q <= 0;
      end else if (stable_q < TX_HIST) begin
        stable_q <= stable_q + 1;
      end
    end
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_regressor
    int unsigned train_lag;
    int unsigned track_lag;
    assign train_lag = LAT_FE_RESIDUAL + int'(bulk_delay) + k;
    assign track_lag = LAT_FE + lat_ffe(int'(main_pos)) + LAT_DFE + int'(bulk_delay) + k;

    a_regressor_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) update_en && stable_q >= TX_HIST - 1 |->
        regressor[k] == tx_hist_q[step_train ? train_lag : track_lag]);
  end

  // Force wins over the update and the slip shift of the same coefficient
  logic force_q;
  logic [TAP_IDX_W-1:0] force_index_q;
  longint force_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_q <= 1'b0;
      force_index_q <= '0;
      force_value_q <= 0;
    end else begin
      force_q <= force_valid && (32'(force_index) < TAPS);
      force_index_q <= force_index[TAP_IDX_W-1:0];
      force_value_q <= clamp(longint'($signed(force_data)), CoefMin, CoefMax);
    end
  end

  a_force_wins :
  assert property (@(posedge clk) disable iff (!rst_n) force_q |->
      longint'(coef[force_index_q]) == force_value_q);

  // Freeze, HOLD and a silent transmitter keep every coefficient
  logic adapt_off;
  logic coef_changed;
  assign adapt_off = freeze || mode == MODE_HOLD || !tx_active;

  always_comb begin
    coef_changed = 1'b0;
    for (int k = 0; k < TAPS; k++) begin
      if (coef[k] != coef_prev_q[k]) coef_changed = 1'b1;
    end
  end

  a_freeze_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_off && !force_valid && !restart &&
      !shift_fwd && !shift_bwd |=> !coef_changed);

  a_tx_off_keeps_taps :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_active && !force_valid && !restart &&
      !shift_fwd && !shift_bwd |=> !coef_changed);

  a_leak_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) leak_step |-> leak_shift != '0);

  a_no_update_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_off |-> !update_en && !leak_step);

  // Restart clears every tap that is not forced in the same cycle
  for (genvar k = 0; k < TAPS; k++) begin : g_restart
    a_restart_clears :
    assert property (@(posedge clk) disable iff (!rst_n) restart && !(force_valid &&
        force_index == COEF_IDX_W'(k)) |=> coef[k] == '0);
  end

  // Slip shift: one tap toward the tail (forward) or the head (backward), vacated tap zero
  logic slip_check_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_check_q <= 1'b0;
    end else begin
      slip_check_q <= (shift_fwd || shift_bwd) && !force_valid && !restart && !update_en && !leak_step;
    end
  end

  a_slip_shifts_taps :
  assert property (@(posedge clk) disable iff (!rst_n) slip_check_q |-> only_shifted);

  a_slip_from_master :
  assert property (@(posedge clk) disable iff (!rst_n) shift_fwd || shift_bwd |-> $past(
      role_master && (slip_fwd || slip_bwd), LAT_AFE_NOMINAL + LAT_FE_ECHO - 2
  ));

  a_slip_timing :
  assert property (@(posedge clk) disable iff (!rst_n) role_master && slip_fwd && !slip_bwd |->
      ##(LAT_AFE_NOMINAL + LAT_FE_ECHO - 2) shift_fwd);

  a_slips_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(slip_fwd && slip_bwd));

  a_shift_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_fwd && shift_bwd));

  // Snapshot and registered readback against an own shadow copy, from the first snapshot on
  logic signed [EC_COEF_W-1:0] shadow_q[TAPS];
  logic shadow_valid_q;
  logic read_check_q;
  logic [WORD_W-1:0] read_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) shadow_q[k] <= '0;
      shadow_valid_q <= 1'b0;
      read_check_q <= 1'b0;
      read_expected_q <= '0;
    end else begin
      if (snap_req) begin
        for (int k = 0; k < TAPS; k++) shadow_q[k] <= coef[k];
        shadow_valid_q <= 1'b1;
      end
      read_check_q <= shadow_valid_q || (32'(read_index) >= TAPS);
      read_expected_q <= (32'(read_index) < TAPS) ? WORD_W'(shadow_q[read_index[TAP_IDX_W-1:0]]) : '0;
    end
  end

  a_readback :
  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> read_data == read_expected_q);

  // Illegal transmit code flagged one cycle later
  a_tx_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) tx_illegal == $past(
      tx_symbol == SYM_ILLEGAL
  ));

endmodule

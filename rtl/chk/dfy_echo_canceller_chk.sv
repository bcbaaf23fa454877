// Assertions for the echo canceller
module dfy_echo_canceller_chk
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS,
    parameter int unsigned SUM_W = EC_CHAIN_W + $clog2(TAPS + 1),
    parameter int unsigned LEAK_IDX_W = $clog2(TAPS + 1),
    parameter int unsigned TAIL_W = 26,
    parameter int unsigned FIX_W = EC_CHAIN_W + 2,
    parameter int unsigned UR_W = EC_TAIL_U_W - EC_TAIL_U_FRAC + 4,
    parameter int unsigned ERROR_W = (ERR_W > SAMPLE_W) ? ERR_W : SAMPLE_W,
    parameter int unsigned OUT_SUM_W = TAIL_W + 1,
    parameter int unsigned GAIN_W = EC_COEF_W + EC_TAIL_GAIN_EXTRA
) (
    input logic                              clk,
    input logic                              rst_n,
    input sym_t                              tx_symbol,
    input logic signed [       SAMPLE_W-1:0] estimate,
    input loop_mode_e                        mode,
    input logic                              freeze,
    input logic                              restart,
    input logic                              force_valid,
    input logic        [     COEF_IDX_W-1:0] force_index,
    input logic        [         WORD_W-1:0] force_data,
    input logic                              snap_req,
    input logic        [     COEF_IDX_W-1:0] read_index,
    input logic        [         WORD_W-1:0] read_data,
    input logic                              sat_event,
    input logic                              err_valid,
    input logic                              tx_active,
    input logic                              tx_illegal,
    input logic        [      EC_BULK_W-1:0] bulk_delay,
    input logic        [      FFE_POS_W-1:0] main_pos,
    input logic        [        SHIFT_W-1:0] leak_shift,
    input logic        [LEAK_INTERVAL_W-1:0] leak_interval,
    input logic        [        SHIFT_W-1:0] loop_shift,
    input logic        [   EC_TAIL_K1_W-1:0] tail_k1,
    input logic        [   EC_TAIL_K2_W-1:0] tail_k2,
    input logic                              tail_add,
    input logic                              role_master,
    input logic                              slip_fwd,
    input logic                              slip_bwd,
    input logic signed [      EC_COEF_W-1:0] coef            [    TAPS],
    input logic signed [          SUM_W-1:0] partial         [1:TAPS-1],
    input logic signed [      EC_COEF_W-1:0] step,
    input sym_t                              regressor       [    TAPS],
    input logic                              update_en,
    input logic                              leak_step,
    input logic        [     LEAK_IDX_W-1:0] leak_ptr,
    input logic signed [      EC_COEF_W-1:0] leak_amount,
    input logic                              shift_fwd,
    input logic                              shift_bwd,
    input logic signed [      EC_COEF_W-1:0] gain,
    input logic signed [         GAIN_W-1:0] gain_accumulator,
    input logic signed [           GAIN_W:0] gain_step,
    input logic                              gain_update,
    input logic                              gain_leak,
    input logic signed [    EC_TAIL_U_W-1:0] tail_state,
    input logic signed [           UR_W-1:0] tail_regressor,
    input logic signed [        ERROR_W-1:0] tail_error,
    input logic signed [        ERROR_W-1:0] tail_error_in,
    input logic                              tail_error_valid,
    input logic signed [         TAIL_W-1:0] tail_term,
    input logic signed [          FIX_W-1:0] correction,
    input logic signed [      OUT_SUM_W-1:0] output_sum
);

  localparam int unsigned BULK_MAX = (1 << EC_BULK_W) - 1;
  localparam int unsigned MAIN_POS_MAX = (1 << FFE_POS_W) - 1;
  localparam int unsigned TRACK_LAT = LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned TX_HIST = BULK_MAX + TRACK_LAT + MAIN_POS_MAX + TAPS + 4;
  localparam int unsigned ERR_LINE = MAIN_POS_MAX + 1;
  localparam int unsigned UR_LINE = TRACK_LAT + MAIN_POS_MAX + 8;
  localparam int unsigned TAIL_SETTLE = 1 << 17;
  localparam longint CoefMax = (64'sd1 <<< (EC_COEF_W - 1)) - 1;
  localparam longint CoefMin = -CoefMax - 1;
  localparam longint ChainMax = (64'sd1 <<< (EC_CHAIN_W - 1)) - 1;
  localparam longint SampleMax = (64'sd1 <<< (SAMPLE_W - 1)) - 1;
  localparam longint SampleMin = -SampleMax - 1;
  localparam longint TailMax = (64'sd1 <<< (TAIL_W - 1)) - 1;
  localparam longint TailMin = -TailMax - 1;
  localparam longint Round = 64'sd1 <<< (EC_CHAIN_FRAC - 1);
  localparam longint OneSymbol = 64'sd1 <<< EC_TAIL_U_FRAC;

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

  function automatic longint floor_div(input longint value, input int unsigned shift);
    return value >>> shift;
  endfunction

  // value / 2^shift rounded to nearest on the magnitude, so a tie goes away from zero
  function automatic longint round_away(input longint value, input int unsigned shift);
    longint magnitude;
    if (shift == 0) return value;
    magnitude = (value < 0) ? -value : value;
    magnitude = (magnitude + (64'sd1 <<< (shift - 1))) >>> shift;
    return (value < 0) ? -magnitude : magnitude;
  endfunction

  // Tap by its full index; an index past the last tap selects none
  function automatic longint tap_at(input logic signed [EC_COEF_W-1:0] taps[TAPS],
                                    input logic [COEF_IDX_W-1:0] index);
    for (int k = 0; k < TAPS; k++) if (32'(index) == k) return longint'(taps[k]);
    return 0;
  endfunction

  function automatic longint chain_round(input longint value);
    return clamp(floor_div(value + 32, EC_COEF_FRAC - EC_CHAIN_FRAC), -ChainMax - 1, ChainMax);
  endfunction

  // Tail recursion written from the magnitudes: |u| shrinks by ceil(|u| / 2^k1) and moves by
  // floor(|u| / 2^k2)
  function automatic longint tail_next(input longint state, input int unsigned k1,
                                       input int unsigned k2, input logic add, input sym_t symbol);
    longint magnitude;
    longint first;
    longint second;
    longint sign;
    if (k1 == 0) return 0;
    sign = (state < 0) ? -1 : 1;
    magnitude = (state < 0) ? -state : state;
    first = (magnitude + (64'sd1 <<< k1) - 1) >>> k1;
    second = (k2 > k1) ? (magnitude >>> k2) : 0;
    return state - sign * first + (add ? sign * second : -sign * second) + signed_term(
        OneSymbol, symbol
    );
  endfunction

  // Own transmit history: tx_hist_q[j] holds s[c-1-j]
  sym_t   tx_hist_q[TX_HIST];
  longint cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < TX_HIST; j++) tx_hist_q[j] <= SYM_ZERO;
      cycle_q <= 0;
    end else begin
      tx_hist_q[0] <= clean(tx_symbol);
      for (int j = 1; j < TX_HIST; j++) tx_hist_q[j] <= tx_hist_q[j-1];
      cycle_q <= cycle_q + 1;
    end
  end

  // Configuration held steady: counts cycles since the bulk delay, main tap or pole changed
  logic [EC_BULK_W-1:0] bulk_prev_q;
  logic [FFE_POS_W-1:0] main_pos_prev_q;
  logic [EC_TAIL_K1_W+EC_TAIL_K2_W:0] pole_prev_q;
  int unsigned stable_q;
  int unsigned pole_stable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bulk_prev_q <= '0;
      main_pos_prev_q <= '0;
      pole_prev_q <= '0;
      stable_q <= 0;
      pole_stable_q <= 0;
    end else begin
      bulk_prev_q <= bulk_delay;
      main_pos_prev_q <= main_pos;
      pole_prev_q <= {tail_k1, tail_k2, tail_add};
      if (bulk_prev_q != bulk_delay || main_pos_prev_q != main_pos) begin
        stable_q <= 0;
      end else if (stable_q < TX_HIST) begin
        stable_q <= stable_q + 1;
      end
      if (bulk_prev_q != bulk_delay || pole_prev_q != {tail_k1, tail_k2, tail_add}) begin
        pole_stable_q <= 0;
      end else if (pole_stable_q < TAIL_SETTLE) begin
        pole_stable_q <= pole_stable_q + 1;
      end
    end
  end

  // Own tail recursion in the unit's time frame; it follows the unit's state while the bulk
  // delay changes, because a history with another delay would never agree again
  longint tail_q;
  longint tail_expected;
  logic   tail_tracking;

  assign tail_tracking = stable_q >= TAPS + 4;
  assign tail_expected = tail_next(
      tail_q, int'(tail_k1), int'(tail_k2), tail_add, tx_hist_q[int'(bulk_delay)+TAPS-4]
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= 0;
    end else if (!tail_tracking) begin
      tail_q <= tail_next(
          longint'(tail_state),
          int'(tail_k1),
          int'(tail_k2),
          tail_add,
          tx_hist_q[int'(bulk_delay)+TAPS-4]
      );
    end else begin
      tail_q <= tail_expected;
    end
  end

  a_tail_state_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tail_tracking |-> longint'(tail_state) ==
      tail_q);

  // Tight bound once the pole has settled, the bound of the slowest pole at any time
  longint tail_bound;

  assign tail_bound = (64'sd1 <<< ((pole_stable_q >= TAIL_SETTLE - 1) ? int'(tail_k1) + 13 :
      (1 << EC_TAIL_K1_W) + 12)) + OneSymbol;

  a_tail_state_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      longint'(tail_state) <= tail_bound && longint'(tail_state) >= -tail_bound);

  a_tail_off_clears_state :
  assert property (@(posedge clk) disable iff (!rst_n) tail_k1 == '0 |=> tail_state == '0);

  // Rounded tail state, by age: ur_line_q[j] holds round(u state of j cycles ago)
  longint ur_line_q[UR_LINE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < UR_LINE; j++) ur_line_q[j] <= 0;
    end else begin
      ur_line_q[0] <= floor_div(tail_q + 128, 8);
      for (int j = 1; j < UR_LINE; j++) ur_line_q[j] <= ur_line_q[j-1];
    end
  end

  // Coefficient arithmetic: taps and gain saturate, never wrap
  longint expected[TAPS];
  logic [TAPS-1:0] out_of_range;
  longint gain_expected;
  logic gain_out_of_range;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      longint raw;
      raw = longint'(coef[k]);
      if (leak_step && leak_ptr == LEAK_IDX_W'(k)) begin
        raw -= longint'(leak_amount);
      end else if (update_en) begin
        raw += signed_term(longint'(step), regressor[k]);
      end
      out_of_range[k] = (raw > CoefMax) || (raw < CoefMin);
      expected[k] = clamp(raw, CoefMin, CoefMax);
    end
  end

  // g's accumulator carries EC_TAIL_GAIN_EXTRA fraction bits below g
  localparam longint GainMax = (64'sd1 <<< (GAIN_W - 1)) - 1;
  localparam longint GainMin = -GainMax - 1;

  always_comb begin
    longint raw;
    raw = longint'(gain_accumulator);
    if (gain_leak) begin
      raw -= longint'(leak_amount);
    end else if (gain_update) begin
      raw += longint'(gain_step);
    end
    gain_out_of_range = (raw > GainMax) || (raw < GainMin);
    gain_expected = clamp(raw, GainMin, GainMax);
  end

  a_tail_gain_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      longint'(gain) == (longint'(gain_accumulator) >>> EC_TAIL_GAIN_EXTRA));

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

  logic   gain_plain_q;
  longint gain_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_plain_q <= 1'b0;
      gain_expected_q <= 0;
    end else begin
      gain_plain_q <= !(force_valid && force_index == COEF_IDX_W'(EC_TAIL_INDEX)) && !restart;
      gain_expected_q <= gain_expected;
    end
  end

  a_tail_gain_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) gain_plain_q |->
      longint'(gain_accumulator) == gain_expected_q);

  // Saturation event: a clamped value loaded into a tap or g, through the shift or by a force, or
  // a saturated estimate
  logic force_out_of_range;
  logic force_applied;
  logic [TAPS-1:0] loaded_clamp;
  logic gain_loaded_clamp;
  logic estimate_clamp;
  logic sat_expected_q;
  logic sat_ready_q;

  assign force_out_of_range = longint'($signed(
      force_data
  )) > CoefMax || longint'($signed(
      force_data
  )) < CoefMin;
  assign force_applied = force_valid &&
      (32'(force_index) < TAPS || 32'(force_index) == EC_TAIL_INDEX);
  assign estimate_clamp = (longint'(output_sum) >>> EC_CHAIN_FRAC) > SampleMax ||
      (longint'(output_sum) >>> EC_CHAIN_FRAC) < SampleMin;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      if (restart || (force_valid && force_index == COEF_IDX_W'(k))) begin
        loaded_clamp[k] = 1'b0;
      end else if (shift_fwd) begin
        loaded_clamp[k] = (k > 0) && out_of_range[(k>0)?k-1 : 0];
      end else if (shift_bwd) begin
        loaded_clamp[k] = (k == TAPS - 1) ? gain_out_of_range : out_of_range[(k<TAPS-1)?k+1 : k];
      end else begin
        loaded_clamp[k] = out_of_range[k];
      end
    end
    gain_loaded_clamp = gain_out_of_range && !restart &&
        !(force_valid && force_index == COEF_IDX_W'(EC_TAIL_INDEX));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_expected_q <= 1'b0;
      sat_ready_q <= 1'b0;
    end else begin
      sat_expected_q <= (|loaded_clamp) || gain_loaded_clamp || (force_applied && force_out_of_range)
          || estimate_clamp;
      sat_ready_q <= 1'b1;
    end
  end

  a_sat_event :
  assert property (@(posedge clk) disable iff (!rst_n) sat_ready_q |-> sat_event == sat_expected_q);

  // Gain adapts only inside the gate and with the tail section on
  logic adapt_off;
  assign adapt_off = freeze || mode == MODE_HOLD || !tx_active;

  a_tail_off_keeps_gain :
  assert property (@(posedge clk) disable iff (!rst_n) tail_k1 == '0 |-> !gain_update && !gain_leak);

  a_gain_gated :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_off |-> !gain_update && !gain_leak);

  // Partial sums stay within the range of the rounded taps they hold, so none can wrap. Stage k
  // holds TAPS - k terms plus the forward slips less the backward ones since its sum was made: a
  // forward slip keeps the sum in place with one term more, a backward one moves it two stages
  // with one term added.
  int terms_extra_q[1:TAPS+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= TAPS + 1; k++) terms_extra_q[k] <= 0;
    end else begin
      for (int k = 1; k < TAPS; k++) begin
        if (shift_fwd) terms_extra_q[k] <= terms_extra_q[k] + 1;
        else if (shift_bwd) terms_extra_q[k] <= terms_extra_q[k+2] - 1;
        else terms_extra_q[k] <= terms_extra_q[k+1];
      end
    end
  end

  for (genvar k = 1; k < TAPS; k++) begin : g_partial
    longint reach;

    assign reach = (longint'(TAPS) - longint'(k) + longint'(terms_extra_q[k])) <<< (EC_CHAIN_W - 1);

    a_partial_sum_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        longint'(partial[k]) - Round <= reach && longint'(partial[k]) - Round >= -reach);
  end

  // Pure cycles: taps unchanged except by a slip shift, with g into the last tap going backward, g
  // unchanged, and no force, restart or leak step in the cycle before, even one that changed nothing
  logic signed [EC_COEF_W-1:0] coef_prev_q[TAPS];
  logic signed [EC_COEF_W-1:0] gain_prev_q;
  logic shift_fwd_prev_q;
  logic shift_bwd_prev_q;
  logic event_prev_q;
  logic only_shifted;
  int unsigned quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) coef_prev_q[k] <= '0;
      gain_prev_q <= '0;
      shift_fwd_prev_q <= 1'b0;
      shift_bwd_prev_q <= 1'b0;
      event_prev_q <= 1'b0;
    end else begin
      for (int k = 0; k < TAPS; k++) coef_prev_q[k] <= coef[k];
      gain_prev_q <= gain;
      shift_fwd_prev_q <= shift_fwd;
      shift_bwd_prev_q <= shift_bwd;
      event_prev_q <= force_valid || restart || leak_step;
    end
  end

  always_comb begin
    only_shifted = bulk_prev_q == bulk_delay && gain == gain_prev_q && !event_prev_q;
    for (int k = 0; k < TAPS; k++) begin
      logic signed [EC_COEF_W-1:0] shifted;
      if (shift_fwd_prev_q) begin
        shifted = (k == 0) ? '0 : coef_prev_q[k-1];
      end else if (shift_bwd_prev_q) begin
        shifted = (k == TAPS - 1) ? gain_prev_q : coef_prev_q[k+1];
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

  // Estimate of sample c-1 against the direct form of the rounded taps of cycle c plus the tail
  // term from the own recursion and g of cycle c-2, whenever the taps were constant (up to slip
  // shifts) while the sample's taps were summed
  longint gain_prev2_q;
  longint direct_sum;
  logic signed [SAMPLE_W-1:0] direct_q;
  logic direct_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_prev2_q <= 0;
    end else begin
      gain_prev2_q <= longint'(gain_prev_q);
    end
  end

  longint tail_term_expected;

  assign tail_term_expected = clamp(
      floor_div(gain_prev2_q * ur_line_q[2] + 512, 10), TailMin, TailMax
  );

  a_tail_term :
  assert property (@(posedge clk) disable iff (!rst_n) tail_tracking |-> longint'(tail_term) ==
      tail_term_expected);

  always_comb begin
    direct_sum = Round + tail_term_expected;
    for (int k = 0; k < TAPS; k++) begin
      direct_sum += signed_term(chain_round(longint'(coef[k])), tx_hist_q[int'(bulk_delay)+k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_q <= '0;
      direct_valid_q <= 1'b0;
    end else begin
      direct_q <= SAMPLE_W'(clamp(floor_div(direct_sum, EC_CHAIN_FRAC), SampleMin, SampleMax));
      direct_valid_q <= only_shifted && quiet_q >= TAPS - 1 && tail_tracking;
    end
  end

  a_estimate_direct_form :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid_q |-> estimate == direct_q);

  // Correction from the creation parity of each sum in flight, the two head windows of forward
  // slips, tap 79 before the last forward slip and the new last tap of the last backward slip
  logic   parity_q;
  logic   forward_last_q;
  logic   made_q         [1:TAPS+1];
  int     head_count_q;
  longint head_coef_q;
  int     second_count_q;
  longint second_coef_q;
  logic   jumped_q;
  longint fore_coef_q;
  longint back_coef_q;
  logic   back_load_q;
  int     count_down;

  assign count_down = shift_bwd ? 2 : 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      forward_last_q <= 1'b0;
      for (int k = 1; k <= TAPS + 1; k++) made_q[k] <= 1'b0;
      head_count_q <= 0;
      head_coef_q <= 0;
      second_count_q <= 0;
      second_coef_q <= 0;
      jumped_q <= 1'b0;
      fore_coef_q <= 0;
      back_load_q <= 1'b0;
    end else begin
      back_load_q <= shift_bwd;
      if (shift_fwd || shift_bwd) begin
        parity_q <= !parity_q;
        forward_last_q <= shift_fwd;
      end
      // Sums entering at the last stage, and the empty one a backward slip loads there, carry
      // the parity from before the slip
      for (int k = 1; k < TAPS; k++) begin
        if (shift_fwd) made_q[k] <= made_q[k];
        else if (shift_bwd) made_q[k] <= (k + 2 >= TAPS) ? parity_q : made_q[k+2];
        else made_q[k] <= (k + 1 >= TAPS) ? parity_q : made_q[k+1];
      end
      if (shift_fwd) jumped_q <= force_valid || restart || leak_step;
      else if (force_valid || restart || leak_step) jumped_q <= 1'b1;
      // A forward slip opens the first window if it is closed, else the second one after an event
      // since the last forward slip. The second window moves up when the first one runs out.
      if (shift_fwd) begin
        if (head_count_q == 0) begin
          head_count_q <= TAPS - 1;
          head_coef_q  <= chain_round(longint'(coef[TAPS-1]));
        end else if (jumped_q) begin
          second_count_q <= TAPS - 1;
          second_coef_q  <= chain_round(longint'(coef[TAPS-1]));
        end
        fore_coef_q <= chain_round(longint'(coef[TAPS-1]));
      end else if (head_count_q <= count_down) begin
        head_count_q   <= (second_count_q > count_down) ? second_count_q - count_down : 0;
        head_coef_q    <= second_coef_q;
        second_count_q <= 0;
      end else begin
        head_count_q   <= head_count_q - count_down;
        second_count_q <= (second_count_q > count_down) ? second_count_q - count_down : 0;
      end
    end
  end

  // The backward coefficient is the new last tap, which shows one cycle after the slip
  longint back_coef_now;
  longint correction_expected;

  assign back_coef_now = back_load_q ? chain_round(longint'(coef[TAPS-1])) : back_coef_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_coef_q <= 0;
    end else begin
      back_coef_q <= back_coef_now;
    end
  end

  always_comb begin
    sym_t inner;
    sym_t outer;
    inner = tx_hist_q[int'(bulk_delay)+TAPS-1];
    outer = tx_hist_q[int'(bulk_delay)+TAPS];
    correction_expected = 0;
    if (made_q[1] != parity_q && forward_last_q) begin
      correction_expected = -signed_term((head_count_q > 0) ? head_coef_q : fore_coef_q, outer);
    end else if (made_q[1] != parity_q) begin
      correction_expected = signed_term(back_coef_now, inner);
    end else if (!forward_last_q && head_count_q > 0) begin
      correction_expected = signed_term(back_coef_now - head_coef_q, inner);
    end
  end

  a_correction_terms :
  assert property (@(posedge clk) disable iff (!rst_n) stable_q >= TAPS + 2 |->
      longint'(correction) == correction_expected);

  // Error samples: the cycles of the last valid errors, newest first. The error's sample is the
  // newest sample of the error that came main_pos valid errors earlier.
  longint err_cycle_q  [ERR_LINE];
  longint err_cycle_now[ERR_LINE];
  longint sample_track;
  logic   one_bubble;

  always_comb begin
    err_cycle_now[0] = cycle_q;
    for (int j = 1; j < ERR_LINE; j++) err_cycle_now[j] = err_cycle_q[j-1];
    sample_track = err_cycle_now[main_pos] - longint'(TRACK_LAT);
    one_bubble = cycle_q - err_cycle_now[main_pos] <= longint'(main_pos) + 1 &&
        err_cycle_now[main_pos] > longint'(TX_HIST);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < ERR_LINE; j++) err_cycle_q[j] <= -longint'(TX_HIST);
    end else if (err_valid) begin
      for (int j = 0; j < ERR_LINE; j++) err_cycle_q[j] <= err_cycle_now[j];
    end
  end

  // Registered with the step: the error's sample, whether it is checkable
  longint sample_q;
  logic   sample_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q <= 0;
      sample_ok_q <= 1'b0;
    end else begin
      sample_q <= (mode == MODE_TRAIN) ? cycle_q - longint'(LAT_FE_RESIDUAL) : sample_track;
      sample_ok_q <= stable_q >= TX_HIST - 1 && main_pos_prev_q == main_pos &&
          bulk_prev_q == bulk_delay && (mode == MODE_TRAIN || (err_valid && one_bubble));
    end
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_regressor
    a_regressor_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) update_en && sample_ok_q |->
        regressor[k] == tx_hist_q[int'(cycle_q - 1 - sample_q) + int'(bulk_delay) + k]);
  end

  // Tail regressor of g, one cycle after the error: rounded state of sample m is the state of
  // cycle m-2, rounded in cycle m-1
  a_tail_regressor_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) sample_ok_q && tail_tracking |->
      longint'(tail_regressor) == ur_line_q[int'(cycle_q - sample_q)+1]);

  // Error of g: bounded at 4 times the checker's own mean of the bounded magnitudes, which
  // restarts at 2^(ERROR_W - 1)
  longint clip_level_q;
  longint clip_bound;
  longint clip_expected_q;
  logic   clip_ready_q;
  logic   clip_valid_q;

  assign clip_bound = (clip_level_q >>> (EC_TAIL_LEVEL_SHIFT - EC_TAIL_CLIP_SHIFT)) <
      longint'(EC_TAIL_CLIP_MIN) ? longint'(EC_TAIL_CLIP_MIN) :
      clip_level_q >>> (EC_TAIL_LEVEL_SHIFT - EC_TAIL_CLIP_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_level_q <= 64'sd1 <<< (ERROR_W - 1 + EC_TAIL_LEVEL_SHIFT);
      clip_expected_q <= 0;
      clip_ready_q <= 1'b0;
      clip_valid_q <= 1'b0;
    end else begin
      clip_expected_q <= clamp(longint'(tail_error_in), -clip_bound, clip_bound);
      clip_ready_q <= 1'b1;
      clip_valid_q <= tail_error_valid;
      if (restart) begin
        clip_level_q <= 64'sd1 <<< (ERROR_W - 1 + EC_TAIL_LEVEL_SHIFT);
      end else if (clip_valid_q) begin
        clip_level_q <= clip_level_q + floor_div(
            ((clip_expected_q < 0) ? -clip_expected_q : clip_expected_q) * (64'sd1 <<< EC_TAIL_LEVEL_SHIFT) -
              clip_level_q,
            EC_TAIL_LEVEL_SHIFT
        );
      end
    end
  end

  a_tail_error_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) clip_ready_q |->
      longint'(tail_error) == clip_expected_q);

  // Step of the taps from the error and shift of the cycle before
  longint tap_step_expected_q;
  logic   tap_step_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_step_expected_q <= 0;
      tap_step_ready_q <= 1'b0;
    end else begin
      tap_step_expected_q <= round_away(
          longint'(tail_error_in) * (64'sd1 <<< EC_COEF_FRAC), int'(loop_shift)
      );
      tap_step_ready_q <= 1'b1;
    end
  end

  a_tap_step :
  assert property (@(posedge clk) disable iff (!rst_n) tap_step_ready_q |->
      longint'(step) == tap_step_expected_q);

  // Step of g: shift from the loop shift, K1 and mode of the error's cycle, bit length of the
  // regressor in the next, at least K1 - 1
  logic [SHIFT_W-1:0] gain_shift_q;
  logic gain_train_q;
  logic [EC_TAIL_K1_W-1:0] gain_k1_q;
  longint gain_step_expected;
  longint gain_step_line_q[2];
  logic [2:0] gain_step_ready_q;

  always_comb begin
    longint magnitude;
    longint product;
    int length;
    int length_power;
    int step_shift;
    magnitude = (tail_regressor < 0) ? -longint'(tail_regressor) : longint'(tail_regressor);
    length = 0;
    for (int i = 0; i < UR_W; i++) if ((magnitude >> 4) >= (64'sd1 <<< i)) length = i + 1;
    if (2 * length < int'(gain_k1_q) - int'(EC_TAIL_NORM_FLOOR)) begin
      length_power = int'(gain_k1_q) - int'(EC_TAIL_NORM_FLOOR);
    end else begin
      length_power = 2 * length;
    end
    step_shift = int'(gain_shift_q) + length_power -
        (gain_train_q ? int'(EC_TAIL_NORM_TRAIN) : -int'(EC_TAIL_NORM_TRACK));
    if (step_shift < int'(gain_k1_q) + int'(EC_TAIL_SHIFT_MARGIN)) begin
      step_shift = int'(gain_k1_q) + int'(EC_TAIL_SHIFT_MARGIN);
    end
    product = longint'(tail_error) * longint'(tail_regressor);
    if (step_shift <= 6 + int'(EC_TAIL_GAIN_EXTRA)) begin
      gain_step_expected = product <<< (6 + int'(EC_TAIL_GAIN_EXTRA) - step_shift);
    end else begin
      gain_step_expected = round_away(product, step_shift - 6 - EC_TAIL_GAIN_EXTRA);
    end
    gain_step_expected = clamp(gain_step_expected, -(64'sd1 <<< GAIN_W), (64'sd1 <<< GAIN_W) - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_shift_q <= '0;
      gain_train_q <= 1'b0;
      gain_k1_q <= '0;
      gain_step_line_q[0] <= 0;
      gain_step_line_q[1] <= 0;
      gain_step_ready_q <= '0;
    end else begin
      gain_shift_q <= loop_shift;
      gain_train_q <= mode == MODE_TRAIN;
      gain_k1_q <= tail_k1;
      gain_step_line_q[0] <= gain_step_expected;
      gain_step_line_q[1] <= gain_step_line_q[0];
      gain_step_ready_q <= {gain_step_ready_q[1:0], 1'b1};
    end
  end

  a_tail_step :
  assert property (@(posedge clk) disable iff (!rst_n) gain_step_ready_q[2] |->
      longint'(gain_step) == gain_step_line_q[1]);

  // Force wins over the update and the slip shift of the same coefficient
  logic force_q;
  logic force_gain_q;
  logic [COEF_IDX_W-1:0] force_index_q;
  longint force_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_q <= 1'b0;
      force_gain_q <= 1'b0;
      force_index_q <= '0;
      force_value_q <= 0;
    end else begin
      force_q <= force_valid && (32'(force_index) < TAPS);
      force_gain_q <= force_valid && (32'(force_index) == EC_TAIL_INDEX);
      force_index_q <= force_index;
      force_value_q <= clamp(longint'($signed(force_data)), CoefMin, CoefMax);
    end
  end

  longint forced_tap;

  assign forced_tap = tap_at(coef, force_index_q);

  a_force_wins :
  assert property (@(posedge clk) disable iff (!rst_n) force_q |-> forced_tap == force_value_q);

  a_force_gain_wins :
  assert property (@(posedge clk) disable iff (!rst_n) force_gain_q |-> longint'(gain) ==
      force_value_q);

  // Freeze, HOLD and a silent transmitter keep every tap and the gain
  logic coef_changed;

  always_comb begin
    coef_changed = gain != gain_prev_q;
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

  // Drift bound under leakage. A stretch runs while the shift and interval hold, the shift is not
  // zero and no force, restart or slip shift happens, in this cycle and the one before. From its
  // first leak step in the stretch, a coefficient stays within the larger of the bound and its
  // magnitude at that step.
  localparam longint BoundTop = 64'sh3FFF_FFFF_FFFF_FFFF;

  function automatic longint magnitude_of(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint drift_bound(input int shift, input longint visit_cycles,
                                         input longint step_peak);
    longint base;
    base = visit_cycles * step_peak + 1;
    if (shift >= 62 || base > (BoundTop >>> shift)) return BoundTop;
    return base <<< shift;
  endfunction

  logic leak_clean;
  logic leak_clean_q;
  logic [SHIFT_W-1:0] leak_shift_q;
  logic [LEAK_INTERVAL_W-1:0] leak_interval_q;
  logic [EC_TAIL_K1_W-1:0] tail_k1_q;
  logic in_stretch;
  logic gain_in_stretch;
  logic stretch_q;
  logic gain_stretch_q;
  longint visit_cycles;
  longint tap_step_now;
  longint gain_step_now;
  longint tap_step_prev_q;
  longint gain_step_prev_q;
  longint tap_peak;
  longint gain_peak;
  longint tap_peak_q;
  longint gain_peak_q;
  longint tap_bound_q;
  longint gain_bound_q;
  logic [TAPS-1:0] drift_armed_q;
  longint drift_cap_q[TAPS];
  logic gain_drift_armed_q;
  longint gain_drift_cap_q;

  assign leak_clean = leak_shift != '0 && !restart && !force_valid && !shift_fwd && !shift_bwd;
  assign in_stretch = leak_clean && leak_clean_q && leak_shift == leak_shift_q &&
      leak_interval == leak_interval_q;
  assign gain_in_stretch = in_stretch && tail_k1 == tail_k1_q;
  assign visit_cycles = (longint'(TAPS) + 1) * ((leak_interval == '0) ? 1 : longint'(leak_interval));
  assign tap_step_now = update_en ? magnitude_of(longint'(step)) : 0;
  assign gain_step_now = gain_update ? magnitude_of(longint'(gain_step)) : 0;
  assign tap_peak = (stretch_q ? tap_peak_q : tap_step_prev_q) > tap_step_now ?
      (stretch_q ? tap_peak_q : tap_step_prev_q) : tap_step_now;
  assign gain_peak = (gain_stretch_q ? gain_peak_q : gain_step_prev_q) > gain_step_now ?
      (gain_stretch_q ? gain_peak_q : gain_step_prev_q) : gain_step_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leak_clean_q <= 1'b0;
      leak_shift_q <= '0;
      leak_interval_q <= '0;
      tail_k1_q <= '0;
      stretch_q <= 1'b0;
      gain_stretch_q <= 1'b0;
      tap_step_prev_q <= 0;
      gain_step_prev_q <= 0;
      tap_peak_q <= 0;
      gain_peak_q <= 0;
      tap_bound_q <= 0;
      gain_bound_q <= 0;
      drift_armed_q <= '0;
      gain_drift_armed_q <= 1'b0;
      for (int k = 0; k < TAPS; k++) drift_cap_q[k] <= 0;
      gain_drift_cap_q <= 0;
    end else begin
      leak_clean_q <= leak_clean;
      leak_shift_q <= leak_shift;
      leak_interval_q <= leak_interval;
      tail_k1_q <= tail_k1;
      stretch_q <= in_stretch;
      gain_stretch_q <= gain_in_stretch;
      tap_step_prev_q <= tap_step_now;
      gain_step_prev_q <= gain_step_now;
      tap_peak_q <= in_stretch ? tap_peak : 0;
      gain_peak_q <= gain_in_stretch ? gain_peak : 0;
      tap_bound_q <= drift_bound(int'(leak_shift), visit_cycles, tap_peak);
      gain_bound_q <= drift_bound(int'(leak_shift) + EC_TAIL_GAIN_EXTRA, visit_cycles, gain_peak);
      for (int k = 0; k < TAPS; k++) begin
        if (!in_stretch) begin
          drift_armed_q[k] <= 1'b0;
        end else if (leak_step && leak_ptr == LEAK_IDX_W'(k) && !drift_armed_q[k]) begin
          drift_armed_q[k] <= 1'b1;
          drift_cap_q[k]   <= magnitude_of(longint'(coef[k]));
        end
      end
      if (!gain_in_stretch) begin
        gain_drift_armed_q <= 1'b0;
      end else if (gain_leak && !gain_drift_armed_q) begin
        gain_drift_armed_q <= 1'b1;
        gain_drift_cap_q   <= magnitude_of(longint'(gain_accumulator));
      end
    end
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_drift
    a_leak_drift_bound :
    assert property (@(posedge clk) disable iff (!rst_n) drift_armed_q[k] |-> magnitude_of(
        longint'(coef[k])
    ) <= tap_bound_q || magnitude_of(
        longint'(coef[k])
    ) <= drift_cap_q[k]);
  end

  a_leak_drift_bound_gain :
  assert property (@(posedge clk) disable iff (!rst_n) gain_drift_armed_q |-> magnitude_of(
      longint'(gain_accumulator)
  ) <= gain_bound_q || magnitude_of(
      longint'(gain_accumulator)
  ) <= gain_drift_cap_q);

  a_leak_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) leak_step |-> leak_shift != '0);

  a_no_update_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_off |-> !update_en && !leak_step);

  // Restart clears every tap and the gain that are not forced in the same cycle
  for (genvar k = 0; k < TAPS; k++) begin : g_restart
    a_restart_clears :
    assert property (@(posedge clk) disable iff (!rst_n) restart && !(force_valid &&
        force_index == COEF_IDX_W'(k)) |=> coef[k] == '0);
  end

  a_restart_clears_gain :
  assert property (@(posedge clk) disable iff (!rst_n) restart && !(force_valid &&
      force_index == COEF_IDX_W'(EC_TAIL_INDEX)) |=> gain == '0);

  // Slip shift: one tap toward the tail (forward) or the head (backward)
  logic slip_check_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_check_q <= 1'b0;
    end else begin
      slip_check_q <= (shift_fwd || shift_bwd) && !force_valid && !restart && !update_en &&
          !leak_step && !gain_update;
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
  logic signed [EC_COEF_W-1:0] gain_shadow_q;
  logic shadow_valid_q;
  logic read_check_q;
  logic [WORD_W-1:0] read_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) shadow_q[k] <= '0;
      gain_shadow_q <= '0;
      shadow_valid_q <= 1'b0;
      read_check_q <= 1'b0;
      read_expected_q <= '0;
    end else begin
      if (snap_req) begin
        for (int k = 0; k < TAPS; k++) shadow_q[k] <= coef[k];
        gain_shadow_q  <= gain;
        shadow_valid_q <= 1'b1;
      end
      if (32'(read_index) == EC_TAIL_INDEX) begin
        read_check_q <= shadow_valid_q;
        read_expected_q <= WORD_W'(gain_shadow_q);
      end else if (32'(read_index) < TAPS) begin
        read_check_q <= shadow_valid_q;
        read_expected_q <= WORD_W'(tap_at(shadow_q, read_index));
      end else begin
        read_check_q <= 1'b1;
        read_expected_q <= '0;
      end
    end
  end

  a_readback :
  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> read_data == read_expected_q);

  // Illegal transmit code flagged one cycle later; the cycle after reset shows the reset value
  a_tx_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> tx_illegal == $past(
      tx_symbol == SYM_ILLEGAL
  ));

endmodule

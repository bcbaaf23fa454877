// Cycle-level reference model of the echo canceller, written from the unit specification.
// It keeps one accumulator per target sample instead of a register chain: every cycle each tap
// adds its term to the sample it belongs to, and a slip realigns the accumulators of the samples
// in flight. It samples the same inputs as the design and predicts every output.
module dfy_ec_model
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  sym_t                         tx_symbol,
    input  logic signed [  SAMPLE_W-1:0] residual,
    input  logic                         err_valid,
    input  logic signed [     ERR_W-1:0] err_error,
    input  loop_mode_e                   mode,
    input  logic        [   SHIFT_W-1:0] shift,
    input  logic                         restart,
    input  logic                         freeze,
    input  logic                         force_valid,
    input  logic        [COEF_IDX_W-1:0] force_index,
    input  logic        [    WORD_W-1:0] force_data,
    input  logic                         snap_req,
    input  logic        [COEF_IDX_W-1:0] read_index,
    input  logic                         role_master,
    input  logic                         slip_fwd,
    input  logic                         slip_bwd,
    input  logic        [ EC_BULK_W-1:0] bulk_delay,
    input  logic        [ FFE_POS_W-1:0] main_pos,
    input  logic        [   SHIFT_W-1:0] leak_shift,
    input  logic        [          15:0] leak_interval,
    input  logic                         tx_active,
    input  logic        [EC_TAIL_K1_W-1:0] tail_k1,
    input  logic        [EC_TAIL_K2_W-1:0] tail_k2,
    input  logic                         tail_add,
    output logic signed [  SAMPLE_W-1:0] estimate,
    output logic        [    WORD_W-1:0] read_data,
    output logic                         read_known,
    output logic                         sat_event,
    output logic                         tx_illegal,
    output int                           coef_out     [TAPS],
    output longint                       tail_gain,
    output longint                       tail_state,
    output longint                       err_sample
);

  localparam int Ring = 512;
  localparam longint Round = 512;
  localparam longint CoefMax = (64'sd1 <<< 23) - 1;
  localparam longint CoefMin = -(64'sd1 <<< 23);
  localparam int SlipDelay = LAT_AFE_NOMINAL + LAT_FE_ECHO - 2;

  longint cycle;
  int sym[Ring];  // s[t], cleaned transmit symbol of cycle t
  int bulk_sym[Ring];  // b[t], the bulk-delayed symbol the filter sees in cycle t
  int pos_hist[Ring];  // main_pos of cycle t
  longint acc[Ring];  // accumulator of target sample m
  longint w[TAPS];
  longint shadow[TAPS];
  logic shadow_known;
  longint step;
  logic step_valid;
  logic step_train;
  int leak_count;
  int leak_ptr;
  longint leak_amount;
  logic fwd_pipe[SlipDelay];
  logic bwd_pipe[SlipDelay];

  function automatic int idx(input longint t);
    return int'(((t % Ring) + Ring) % Ring);
  endfunction

  function automatic int value_of(input sym_t s);
    case (s)
      SYM_POS: return 1;
      SYM_NEG: return -1;
      default: return 0;
    endcase
  endfunction

  function automatic longint clamp(input longint v, input longint lo, input longint hi);
    return (v > hi) ? hi : (v < lo) ? lo : v;
  endfunction

  // Floor division by 2^n
  function automatic longint floor_shift(input longint v, input int n);
    return v >>> n;
  endfunction

  task automatic clear_all();
    for (int i = 0; i < Ring; i++) begin
      sym[i] = 0;
      bulk_sym[i] = 0;
      pos_hist[i] = 0;
      acc[i] = Round;
    end
    for (int k = 0; k < TAPS; k++) w[k] = 0;
    step = 0;
    step_valid = 1'b0;
    step_train = 1'b0;
    leak_count = 0;
    leak_ptr = 0;
    leak_amount = 0;
    for (int i = 0; i < SlipDelay; i++) begin
      fwd_pipe[i] = 1'b0;
      bwd_pipe[i] = 1'b0;
    end
  endtask

  initial begin
    cycle = 0;
    shadow_known = 1'b0;
    for (int k = 0; k < TAPS; k++) shadow[k] = 0;
    clear_all();
  end

  always @(posedge clk) begin
    longint sum;
    longint scaled;
    logic est_sat;
    logic any_sat;
    logic adapt;
    logic update;
    logic leak_due;
    logic leak_step;
    logic fwd_now;
    logic bwd_now;
    longint next_w[TAPS];
    longint updated[TAPS];
    int x;
    int next_ptr;
    logic train;
    logic track;
    longint error_value;
    longint read_value;
    logic read_valid;

    if (!rst_n) begin
      clear_all();
      estimate   <= '0;
      read_data  <= '0;
      read_known <= 1'b1;
      sat_event  <= 1'b0;
      tx_illegal <= 1'b0;
      for (int k = 0; k < TAPS; k++) coef_out[k] <= 0;
    end else begin
      sym[idx(cycle)] = value_of(tx_symbol);
      pos_hist[idx(cycle)] = int'(main_pos);
      fwd_now = fwd_pipe[SlipDelay-1];
      bwd_now = bwd_pipe[SlipDelay-1];

      // Each tap adds its term to its target; the last tap opens the target
      x = bulk_sym[idx(cycle)];
      for (int k = TAPS - 1; k >= 0; k--) begin
        longint m;
        m = cycle - 1 + k;
        if (k == TAPS - 1) acc[idx(m)] = Round;
        acc[idx(m)] += w[k] * x;
      end
      sum = acc[idx(cycle-1)];
      scaled = sum >>> EC_COEF_FRAC;
      est_sat = (scaled > 8191) || (scaled < -8192);
      estimate <= SAMPLE_W'(clamp(scaled, -8192, 8191));

      // Slip: move the samples in flight to the new tap frame
      if (fwd_now) begin
        for (longint m = cycle + TAPS - 2; m >= cycle; m--) begin
          acc[idx(m)] = acc[idx(m-1)] - w[TAPS-1] * bulk_sym[idx(m-TAPS+1)];
        end
      end else if (bwd_now) begin
        for (longint m = cycle; m <= cycle + TAPS - 3; m++) acc[idx(m)] = acc[idx(m+1)];
        acc[idx(cycle+TAPS-2)] = Round;
      end

      // Coefficient update, leakage, restart, shift, force
      adapt = (mode != MODE_HOLD) && !freeze && tx_active;
      update = adapt && step_valid;
      leak_due = leak_count == 0;
      leak_step = adapt && leak_due && (leak_shift != 0);
      any_sat = 1'b0;
      for (int k = 0; k < TAPS; k++) begin
        longint raw;
        raw = w[k];
        if (leak_step && leak_ptr == k) begin
          raw = w[k] - leak_amount;
        end else if (update) begin
          int regressor;
          if (step_train) begin
            regressor = bulk_sym[idx(cycle-k-LAT_FE_RESIDUAL)];
          end else begin
            longint loaded;
            loaded = cycle - k - 1;
            regressor = bulk_sym[idx(loaded-(LAT_FE+LAT_FFE_PIPE+LAT_DFE-1+pos_hist[idx(loaded)]))];
          end
          raw = w[k] + regressor * step;
        end
        if (raw > CoefMax || raw < CoefMin) any_sat = 1'b1;
        updated[k] = restart ? 0 : clamp(raw, CoefMin, CoefMax);
      end
      for (int k = 0; k < TAPS; k++) begin
        if (fwd_now) next_w[k] = (k == 0) ? 0 : updated[k-1];
        else if (bwd_now) next_w[k] = (k == TAPS - 1) ? 0 : updated[k+1];
        else next_w[k] = updated[k];
      end
      if (force_valid && int'(force_index) < TAPS) begin
        next_w[force_index] = clamp(longint'($signed(force_data)), CoefMin, CoefMax);
      end

      // Leak pointer and the amount for the next step, read from this cycle's value
      next_ptr = leak_step ? ((leak_ptr + 1) % TAPS) : leak_ptr;
      if (restart) begin
        leak_ptr = 0;
        leak_amount = 0;
        leak_count = 0;
      end else begin
        if (leak_shift == 0 || force_valid || fwd_now || bwd_now) leak_amount = 0;
        else leak_amount = floor_shift(w[next_ptr], int'(leak_shift));
        leak_ptr = next_ptr;
        if (adapt)
          leak_count = !leak_due ? leak_count - 1 : (leak_interval != 0) ? int'(leak_interval) - 1 : 0;
      end

      // Snapshot and readback
      read_valid = shadow_known || (int'(read_index) >= TAPS);
      read_value = (int'(read_index) < TAPS) ? shadow[read_index] : 0;
      if (snap_req) begin
        for (int k = 0; k < TAPS; k++) shadow[k] = w[k];
        shadow_known = 1'b1;
      end
      read_data  <= WORD_W'(read_value);
      read_known <= read_valid;

      // Error scaling for the next cycle's update
      train = mode == MODE_TRAIN;
      track = (mode == MODE_TRACK) || (mode == MODE_TRACK_FD);
      error_value = train ? longint'(residual) : longint'(err_error);
      if (shift == 0) step = error_value * 1024;
      else step = (error_value * 1024 + (64'sd1 <<< (shift - 1))) >>> shift;
      step_valid = train || (track && err_valid);
      step_train = train;

      // Slip delay
      for (int i = SlipDelay - 1; i > 0; i--) begin
        fwd_pipe[i] = fwd_pipe[i-1];
        bwd_pipe[i] = bwd_pipe[i-1];
      end
      fwd_pipe[0] = role_master && slip_fwd && !slip_bwd;
      bwd_pipe[0] = role_master && slip_bwd && !slip_fwd;

      for (int k = 0; k < TAPS; k++) begin
        w[k] = next_w[k];
        coef_out[k] <= int'(next_w[k]);
      end
      sat_event  <= any_sat || est_sat;
      tx_illegal <= tx_symbol == SYM_ILLEGAL;

      // The filter sees s[t - bulk] in cycle t + 1
      bulk_sym[idx(cycle+1)] = sym[idx(cycle-longint'(bulk_delay))];
    end
    cycle++;
  end

endmodule

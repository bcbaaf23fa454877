// Echo canceller coefficients. Every tap takes its delayed-LMS step each cycle; leakage visits
// one tap per leak step in round robin, with the tail gain as the last position, and replaces
// that coefficient's LMS step in that cycle. Then come, from weakest to strongest, the
// cold-start clear, the one-tap shift of a master slip (a backward one fills the last tap from
// the tail gain) and the force port. The snapshot shadow and its registered readback, tail gain
// included, are kept here as well.
module dfy_ec_coef_bank
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic signed [ EC_COEF_W-1:0] step,
    input  sym_t                         regressor    [TAPS],
    input  logic                         update_en,
    input  logic                         leak_step,
    input  logic        [   SHIFT_W-1:0] leak_shift,
    input  logic                         restart,
    input  logic                         shift_fwd,
    input  logic                         shift_bwd,
    input  logic                         force_valid,
    input  logic        [COEF_IDX_W-1:0] force_index,
    input  logic signed [ EC_COEF_W-1:0] force_value,
    input  logic                         snap_req,
    input  logic        [COEF_IDX_W-1:0] read_index,
    input  logic signed [ EC_COEF_W-1:0] gain,
    input  logic signed [ EC_COEF_W-1:0] gain_kept,
    input  logic                         gain_sat,
    input  logic signed [ EC_COEF_W-1:0] gain_shadow,
    output logic                         leak_gain,
    output logic signed [ EC_COEF_W-1:0] leak_amount_q,
    output logic signed [ EC_COEF_W-1:0] coef         [TAPS],
    output logic        [    WORD_W-1:0] read_data,
    output logic                         coef_sat_q
);

  localparam int unsigned RAW_W = EC_COEF_W + 1;
  localparam int unsigned TAP_IDX_W = $clog2(TAPS);
  localparam int unsigned LEAK_IDX_W = $clog2(TAPS + 1);
  localparam logic [LEAK_IDX_W-1:0] GainPosition = LEAK_IDX_W'(TAPS);

  // Leak pointer and the amount for the coefficient it points to, read one cycle ahead. The
  // amount is dropped after a force, restart or slip, which may have replaced the value it was
  // read from.
  logic [LEAK_IDX_W-1:0] leak_ptr_q;
  logic [LEAK_IDX_W-1:0] leak_ptr_next;
  logic signed [EC_COEF_W-1:0] leak_read;

  always_comb begin
    leak_ptr_next = leak_ptr_q;
    if (leak_step) leak_ptr_next = (leak_ptr_q == GainPosition) ? '0 : leak_ptr_q + 1'b1;
  end

  assign leak_read = (leak_ptr_next == GainPosition) ? gain : coef[leak_ptr_next[TAP_IDX_W-1:0]];
  assign leak_gain = leak_step && leak_ptr_q == GainPosition;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      leak_ptr_q <= '0;
      leak_amount_q <= '0;
    end else begin
      leak_ptr_q <= leak_ptr_next;
      if (leak_shift == '0 || force_valid || shift_fwd || shift_bwd) begin
        leak_amount_q <= '0;
      end else begin
        leak_amount_q <= leak_read >>> leak_shift;
      end
    end
  end

  // Update: w + s * step, or w - amount on the leaked tap; saturated. Each tap picks one of three
  // shared operand buses, so the choice is one AND-OR per bit.
  logic signed [RAW_W-1:0] step_plus;
  logic signed [RAW_W-1:0] step_minus;
  logic signed [RAW_W-1:0] leak_minus;
  logic signed [EC_COEF_W-1:0] sum[TAPS];
  logic [TAPS-1:0] sum_sign;
  logic [TAPS-1:0] tap_sat;

  assign step_plus  = RAW_W'(step);
  assign step_minus = ~RAW_W'(step);
  assign leak_minus = ~RAW_W'(leak_amount_q);

  for (genvar k = 0; k < TAPS; k++) begin : g_update
    logic leak_here;
    logic add_plus;
    logic add_minus;
    logic signed [RAW_W-1:0] increment;
    logic signed [RAW_W-1:0] raw;
    logic unused_low;

    assign leak_here = leak_step && leak_ptr_q == LEAK_IDX_W'(k);
    assign add_plus = update_en && !leak_here && regressor[k] == SYM_POS;
    assign add_minus = update_en && !leak_here && regressor[k] == SYM_NEG;
    assign increment = ({RAW_W{add_plus}} & step_plus) | ({RAW_W{add_minus}} & step_minus) |
        ({RAW_W{leak_here}} & leak_minus);

    // The carry of a subtraction rides below the LSB, so the add maps to one adder
    assign {raw, unused_low} = {RAW_W'(coef[k]), 1'b1} + {increment, add_minus || leak_here};
    assign tap_sat[k] = raw[RAW_W-1] != raw[RAW_W-2];

    assign sum[k] = EC_COEF_W'(raw);
    assign sum_sign[k] = raw[RAW_W-1];
  end

  // Slip shift, clamp, restart and force, as one AND-OR per bit. The sums are clamped where they
  // are loaded: a clamped sum loads its sign into bit 23 and the opposite into the bits below,
  // which is one more term in the AND-OR. Reset enters through the selects as well, so it costs
  // no gate per bit. A clamped sum counts as a saturation only where it is loaded.
  logic keep;
  logic [TAPS-1:0] loaded_sat;

  assign keep = rst_n && !restart;

  for (genvar k = 0; k < TAPS; k++) begin : g_coef
    logic signed [EC_COEF_W-1:0] from_head;
    logic signed [EC_COEF_W-1:0] from_tail;
    logic signed [EC_COEF_W-1:0] next;
    logic head_sat;
    logic tail_sat;
    logic tail_loaded_sat;
    logic head_sign;
    logic tail_sign;
    logic forced;
    logic take_force;
    logic take_head;
    logic take_tail;
    logic take_own;
    logic clamp_high;
    logic clamp_low;

    if (k == 0) begin : g_head
      assign from_head = '0;
      assign head_sat  = 1'b0;
      assign head_sign = 1'b0;
    end else begin : g_head_body
      assign from_head = sum[k-1];
      assign head_sat  = tap_sat[k-1];
      assign head_sign = sum_sign[k-1];
    end

    // g arrives clamped already, but its clamp still counts in the last tap
    if (k == TAPS - 1) begin : g_tail
      assign from_tail = gain_kept;
      assign tail_sat = 1'b0;
      assign tail_sign = 1'b0;
      assign tail_loaded_sat = gain_sat;
    end else begin : g_tail_body
      assign from_tail = sum[k+1];
      assign tail_sat = tap_sat[k+1];
      assign tail_sign = sum_sign[k+1];
      assign tail_loaded_sat = tap_sat[k+1];
    end

    assign forced = force_valid && force_index == COEF_IDX_W'(k);
    assign take_force = rst_n && forced;
    assign take_head = keep && !forced && shift_fwd;
    assign take_tail = keep && !forced && shift_bwd;
    assign take_own = keep && !forced && !shift_fwd && !shift_bwd;
    assign loaded_sat[k] = (take_head && head_sat) || (take_tail && tail_loaded_sat) ||
        (take_own && tap_sat[k]);
    assign clamp_high = (take_head && head_sat && !head_sign) ||
        (take_tail && tail_sat && !tail_sign) || (take_own && tap_sat[k] && !sum_sign[k]);
    assign clamp_low = (take_head && head_sat && head_sign) ||
        (take_tail && tail_sat && tail_sign) || (take_own && tap_sat[k] && sum_sign[k]);

    assign next[EC_COEF_W-2:0] = ({(EC_COEF_W - 1) {take_force}} & force_value[EC_COEF_W-2:0]) |
        ({(EC_COEF_W - 1) {take_head && !head_sat}} & from_head[EC_COEF_W-2:0]) |
        ({(EC_COEF_W - 1) {take_tail && !tail_sat}} & from_tail[EC_COEF_W-2:0]) |
        ({(EC_COEF_W - 1) {take_own && !tap_sat[k]}} & sum[k][EC_COEF_W-2:0]) |
        {(EC_COEF_W - 1) {clamp_high}};
    assign next[EC_COEF_W-1] = (take_force && force_value[EC_COEF_W-1]) ||
        (take_head && !head_sat && from_head[EC_COEF_W-1]) ||
        (take_tail && !tail_sat && from_tail[EC_COEF_W-1]) ||
        (take_own && !tap_sat[k] && sum[k][EC_COEF_W-1]) || clamp_low;

    always_ff @(posedge clk) begin
      coef[k] <= next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_sat_q <= 1'b0;
    end else begin
      coef_sat_q <= |loaded_sat;
    end
  end

  // Snapshot shadow, taken before this cycle's update and force. It is data only: the register
  // bank marks the snapshot invalid until the first request after a reset, so it has no reset.
  logic signed [EC_COEF_W-1:0] shadow_q[TAPS];

  always_ff @(posedge clk) begin
    if (rst_n && snap_req) begin
      for (int k = 0; k < TAPS; k++) shadow_q[k] <= coef[k];
    end
  end

  // Readback, sign-extended, zero beyond the last tap except for the tail gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (32'(read_index) == EC_TAIL_INDEX) begin
      read_data <= WORD_W'(gain_shadow);
    end else if (32'(read_index) < TAPS) begin
      read_data <= WORD_W'(shadow_q[read_index[TAP_IDX_W-1:0]]);
    end else begin
      read_data <= '0;
    end
  end

endmodule

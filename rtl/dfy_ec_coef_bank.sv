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
    input  logic signed [ EC_COEF_W-1:0] gain_shadow,
    output logic                         leak_gain,
    output logic signed [ EC_COEF_W-1:0] leak_amount_q,
    output logic signed [ EC_COEF_W-1:0] coef         [TAPS],
    output logic signed [ EC_COEF_W-1:0] last_next,
    output logic        [    WORD_W-1:0] read_data,
    output logic                         coef_sat_q
);

  localparam int unsigned RAW_W = EC_COEF_W + 1;
  localparam int unsigned TAP_IDX_W = $clog2(TAPS);
  localparam int unsigned LEAK_IDX_W = $clog2(TAPS + 1);
  localparam logic [LEAK_IDX_W-1:0] GainPosition = LEAK_IDX_W'(TAPS);
  localparam logic signed [EC_COEF_W-1:0] CoefMax = {1'b0, {(EC_COEF_W - 1) {1'b1}}};
  localparam logic signed [EC_COEF_W-1:0] CoefMin = {1'b1, {(EC_COEF_W - 1) {1'b0}}};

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

  // Update: w + s * step, or w - amount on the leaked tap; saturated
  logic signed [EC_COEF_W-1:0] updated[TAPS];
  logic [TAPS-1:0] tap_sat;

  for (genvar k = 0; k < TAPS; k++) begin : g_update
    logic leak_here;
    sym_t sign;
    logic signed [RAW_W-1:0] increment;
    logic signed [RAW_W-1:0] raw;

    assign leak_here = leak_step && leak_ptr_q == LEAK_IDX_W'(k);
    assign sign = (update_en && !leak_here) ? regressor[k] : SYM_ZERO;

    // One's complement and carry for a negative step, as in the filter chain
    always_comb begin
      if (leak_here) begin
        increment = ~RAW_W'(leak_amount_q);
      end else begin
        increment = (sign[0] ? RAW_W'(step) : '0) ^ {RAW_W{sign[1]}};
      end
    end

    // The carry rides below the LSB, so the add maps to one adder
    logic unused_low;

    assign {raw, unused_low} = {RAW_W'(coef[k]), 1'b1} + {increment, sign[1] || leak_here};
    assign tap_sat[k] = raw[RAW_W-1] != raw[RAW_W-2];

    always_comb begin
      if (restart) begin
        updated[k] = '0;
      end else if (tap_sat[k]) begin
        updated[k] = raw[RAW_W-1] ? CoefMin : CoefMax;
      end else begin
        updated[k] = EC_COEF_W'(raw);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_sat_q <= 1'b0;
    end else begin
      coef_sat_q <= |tap_sat;
    end
  end

  // Slip shift of the updated values, then force
  for (genvar k = 0; k < TAPS; k++) begin : g_coef
    logic signed [EC_COEF_W-1:0] from_head;
    logic signed [EC_COEF_W-1:0] from_tail;
    logic signed [EC_COEF_W-1:0] next;

    if (k == 0) begin : g_head
      assign from_head = '0;
    end else begin : g_head_body
      assign from_head = updated[k-1];
    end

    if (k == TAPS - 1) begin : g_tail
      assign from_tail = gain_kept;
    end else begin : g_tail_body
      assign from_tail = updated[k+1];
    end

    always_comb begin
      if (force_valid && force_index == COEF_IDX_W'(k)) begin
        next = force_value;
      end else if (shift_fwd) begin
        next = from_head;
      end else if (shift_bwd) begin
        next = from_tail;
      end else begin
        next = updated[k];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        coef[k] <= '0;
      end else begin
        coef[k] <= next;
      end
    end

    if (k == TAPS - 1) begin : g_last
      assign last_next = next;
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

// Transposed echo filter on the delayed transmit symbols, one ternary add per stage.
// Each stage adds its coefficient rounded to the chain format, with the rounding bit folded into
// the carry, and stage k holds the partial sum of taps k and up for the sample whose estimate
// leaves the chain k cycles later. On a master slip every stage loads the sum of its neighbour,
// and the output stage adds the tail term and the slip correction before rounding.
module dfy_ec_chain
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS   = EC_TAPS,
    parameter int unsigned TAIL_W = 26,
    parameter int unsigned FIX_W  = EC_CHAIN_W + 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  sym_t                        symbol,
    input  logic signed [EC_COEF_W-1:0] coef          [TAPS],
    input  logic signed [   TAIL_W-1:0] tail_term,
    input  logic signed [    FIX_W-1:0] correction,
    input  logic                        shift_fwd,
    input  logic                        shift_bwd,
    output logic signed [ SAMPLE_W-1:0] estimate,
    output logic                        estimate_sat_q
);

  localparam int unsigned SUM_W = EC_CHAIN_W + $clog2(TAPS + 1);
  localparam int unsigned OUT_SUM_W = TAIL_W + 1;
  localparam int unsigned OUT_W = OUT_SUM_W - EC_CHAIN_FRAC;
  localparam int unsigned DROP = EC_COEF_FRAC - EC_CHAIN_FRAC;
  localparam logic signed [SUM_W-1:0] Round = SUM_W'(1) <<< (EC_CHAIN_FRAC - 1);

  if (TAPS < 2) begin : g_taps_check
    $error("dfy_ec_chain needs at least two taps");
  end

  if (OUT_SUM_W <= SUM_W || OUT_SUM_W <= FIX_W) begin : g_width_check
    $error("dfy_ec_chain output sum narrower than its operands");
  end

  logic signed [SUM_W-1:0] partial_q[1:TAPS-1];
  logic signed [SUM_W-1:0] stage_sum[TAPS];

  // Stage terms: the coefficient's top bits, one's complemented for -1, with the rounding bit
  // and the two's complement carry merged into one carry-in. Only the largest coefficients
  // would round past the chain range, so they drop the rounding bit.
  for (genvar k = 0; k < TAPS; k++) begin : g_stage
    logic signed [EC_CHAIN_W-1:0] upper;
    logic top_end;
    logic round_up;
    logic signed [SUM_W-1:0] term;
    logic carry;
    logic signed [SUM_W-1:0] upstream;

    assign upper = coef[k][EC_COEF_W-1:DROP];
    assign top_end = !coef[k][EC_COEF_W-1] && (&coef[k][EC_COEF_W-2:DROP-1]);
    assign round_up = coef[k][DROP-1] && !top_end;
    assign term = (symbol[0] ? SUM_W'(upper) : '0) ^ {SUM_W{symbol[1]}};
    assign carry = symbol[0] ? (symbol[1] ^ round_up) : symbol[1];

    if (k == TAPS - 1) begin : g_tail
      assign upstream = Round;
    end else begin : g_body
      assign upstream = partial_q[k+1];
    end

    assign stage_sum[k] = upstream + term + SUM_W'(carry);
  end

  // Stage registers: forward slip from the stage below, backward from the stage above
  for (genvar k = 1; k < TAPS; k++) begin : g_register
    logic signed [SUM_W-1:0] from_above;

    if (k == TAPS - 1) begin : g_tail
      assign from_above = Round;
    end else begin : g_body
      assign from_above = stage_sum[k+1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        partial_q[k] <= Round;
      end else if (shift_fwd) begin
        partial_q[k] <= stage_sum[k-1];
      end else if (shift_bwd) begin
        partial_q[k] <= from_above;
      end else begin
        partial_q[k] <= stage_sum[k];
      end
    end
  end

  // Output stage: tail term and slip correction, rounding and saturation to SAMPLE
  logic signed [OUT_SUM_W-1:0] output_sum;
  logic signed [OUT_W-1:0] scaled;
  logic signed [SAMPLE_W-1:0] clipped;
  logic [OUT_W-SAMPLE_W:0] top_bits;
  logic estimate_sat;

  assign output_sum = OUT_SUM_W'(stage_sum[0]) + OUT_SUM_W'(tail_term) + OUT_SUM_W'(correction);
  assign scaled = OUT_W'(output_sum >>> EC_CHAIN_FRAC);
  assign top_bits = scaled[OUT_W-1:SAMPLE_W-1];
  assign estimate_sat = (top_bits != '0) && (top_bits != '1);

  always_comb begin
    if (!estimate_sat) begin
      clipped = SAMPLE_W'(scaled);
    end else if (scaled[OUT_W-1]) begin
      clipped = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end else begin
      clipped = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate <= '0;
      estimate_sat_q <= 1'b0;
    end else begin
      estimate <= clipped;
      estimate_sat_q <= estimate_sat;
    end
  end

endmodule

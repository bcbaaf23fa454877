// Transposed echo filter on the delayed transmit symbols, one ternary add per stage.
// Stage k holds the partial sum of taps k and up for the sample whose estimate leaves the chain
// k cycles later, with the rounding constant injected at the tail. On a master slip every partial
// sum in flight is moved one stage, so that each estimate from the first sample at the new code on
// equals the direct-form sum with the shifted coefficients.
module dfy_ec_chain
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  sym_t                        history       [TAPS],
    input  logic signed [EC_COEF_W-1:0] coef          [TAPS],
    input  logic                        shift_fwd,
    input  logic                        shift_bwd,
    output logic signed [ SAMPLE_W-1:0] estimate,
    output logic                        estimate_sat_q
);

  localparam int unsigned SUM_W = EC_COEF_W + $clog2(TAPS + 1);
  localparam int unsigned OUT_W = SUM_W - EC_COEF_FRAC;
  localparam logic signed [SUM_W-1:0] Round = SUM_W'(1) <<< (EC_COEF_FRAC - 1);

  if (TAPS < 2) begin : g_taps_check
    $error("dfy_ec_chain needs at least two taps");
  end

  // One's complement of the coefficient for -1, zero for 0; the carry is the symbol's sign bit.
  // A leftover illegal code (2'b10) also sums to zero this way.
  function automatic logic signed [SUM_W-1:0] flip(input logic signed [EC_COEF_W-1:0] value,
                                                   input sym_t symbol);
    logic signed [SUM_W-1:0] wide;
    wide = SUM_W'(value);
    return (symbol[0] ? wide : '0) ^ {SUM_W{symbol[1]}};
  endfunction

  function automatic sym_t negate(input sym_t symbol);
    return symbol ^ {symbol[0], 1'b0};
  endfunction

  logic signed [SUM_W-1:0] partial_q[1:TAPS-1];
  logic signed [SUM_W-1:0] upstream[TAPS];
  logic signed [SUM_W-1:0] stage_sum[TAPS];
  sym_t symbol;

  assign symbol = history[0];

  // Upstream partial sum of each stage, the tail starts from the rounding constant
  for (genvar k = 0; k < TAPS - 1; k++) begin : g_upstream
    assign upstream[k] = partial_q[k+1];
  end
  assign upstream[TAPS-1] = Round;

  // Estimate stage, never realigned
  assign stage_sum[0] = upstream[0] + flip(coef[0], symbol) + SUM_W'(symbol[1]);

  // Partial-sum stages. A forward slip takes the sum the stage below would have formed and
  // removes the old last tap, which leaves the filter.
  for (genvar k = 1; k < TAPS; k++) begin : g_stage
    logic signed [SUM_W-1:0] operand;
    logic signed [EC_COEF_W-1:0] weight;
    sym_t tail_symbol;

    assign operand = shift_fwd ? partial_q[k] : upstream[k];
    assign weight = shift_fwd ? coef[k-1] : coef[k];
    assign tail_symbol = shift_fwd ? negate(history[TAPS-k]) : SYM_ZERO;
    assign stage_sum[k] = operand + flip(
        weight, symbol
    ) + flip(
        coef[TAPS-1], tail_symbol
    ) + SUM_W'(symbol[1]) + SUM_W'(tail_symbol[1]);
  end

  // Stage registers. A backward slip loads each stage with the sum of the stage above it.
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
      end else if (shift_bwd) begin
        partial_q[k] <= from_above;
      end else begin
        partial_q[k] <= stage_sum[k];
      end
    end
  end

  // Output rounding and saturation to SAMPLE: in range when the bits above the sign agree
  logic signed [OUT_W-1:0] scaled;
  logic signed [SAMPLE_W-1:0] clipped;
  logic [OUT_W-SAMPLE_W:0] top_bits;
  logic estimate_sat;

  assign scaled = OUT_W'(stage_sum[0] >>> EC_COEF_FRAC);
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

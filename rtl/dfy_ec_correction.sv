// Slip correction at the echo filter output. A forward slip leaves the old last tap at lag 80
// in the 79 partial sums in flight, a backward slip leaves the new last tap out of them. We keep
// one term per direction with its own count, lag and coefficient. A slip the other way inside
// the window moves the pending sums by one sample, so it switches that term's lag and stretches
// (backward term) or shortens (forward term) its window by one.
module dfy_ec_correction
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS  = EC_TAPS,
    parameter int unsigned FIX_W = EC_CHAIN_W + 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        shift_fwd,
    input  logic                        shift_bwd,
    input  logic signed [EC_COEF_W-1:0] last_tap,
    input  logic signed [EC_COEF_W-1:0] last_tap_next,
    input  sym_t                        symbol_inner,
    input  sym_t                        symbol_outer,
    output logic signed [    FIX_W-1:0] correction
);

  localparam int unsigned COUNT_W = $clog2(TAPS + 1);
  localparam logic [COUNT_W-1:0] Window = COUNT_W'(TAPS - 1);
  localparam int unsigned DROP = EC_COEF_FRAC - EC_CHAIN_FRAC;
  localparam logic signed [EC_CHAIN_W-1:0] ChainMax = {1'b0, {(EC_CHAIN_W - 1) {1'b1}}};

  function automatic logic signed [EC_CHAIN_W-1:0] chain_round(
      input logic signed [EC_COEF_W-1:0] value);
    logic signed [EC_COEF_W:0] sum;
    sum = (EC_COEF_W + 1)'(value) + (EC_COEF_W + 1)'(1 << (DROP - 1));
    sum = sum >>> DROP;
    return (sum > (EC_COEF_W + 1)'(ChainMax)) ? ChainMax : EC_CHAIN_W'(sum);
  endfunction

  function automatic logic signed [FIX_W-1:0] times(input logic signed [EC_CHAIN_W-1:0] value,
                                                    input sym_t symbol);
    case (symbol)
      SYM_POS: return FIX_W'(value);
      SYM_NEG: return -FIX_W'(value);
      default: return '0;
    endcase
  endfunction

  logic [COUNT_W-1:0] fwd_count_q;
  logic fwd_outer_q;
  logic signed [EC_CHAIN_W-1:0] fwd_coef_q;
  logic [COUNT_W-1:0] bwd_count_q;
  logic bwd_outer_q;
  logic signed [EC_CHAIN_W-1:0] bwd_coef_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_count_q <= '0;
      fwd_outer_q <= 1'b1;
      fwd_coef_q  <= '0;
    end else if (shift_fwd) begin
      fwd_count_q <= Window;
      fwd_outer_q <= 1'b1;
      fwd_coef_q  <= chain_round(last_tap);
    end else if (shift_bwd && fwd_count_q != '0) begin
      fwd_count_q <= (fwd_count_q > COUNT_W'(2)) ? fwd_count_q - COUNT_W'(2) : '0;
      fwd_outer_q <= 1'b0;
    end else if (fwd_count_q != '0) begin
      fwd_count_q <= fwd_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bwd_count_q <= '0;
      bwd_outer_q <= 1'b0;
      bwd_coef_q  <= '0;
    end else if (shift_bwd) begin
      bwd_count_q <= Window;
      bwd_outer_q <= 1'b0;
      bwd_coef_q  <= chain_round(last_tap_next);
    end else if (shift_fwd && bwd_count_q != '0) begin
      bwd_outer_q <= 1'b1;
    end else if (bwd_count_q != '0) begin
      bwd_count_q <= bwd_count_q - 1'b1;
    end
  end

  // Forward term removed, backward term added
  logic signed [FIX_W-1:0] fwd_term;
  logic signed [FIX_W-1:0] bwd_term;

  assign fwd_term = (fwd_count_q != '0) ? times(
      fwd_coef_q, fwd_outer_q ? symbol_outer : symbol_inner
  ) : '0;
  assign bwd_term = (bwd_count_q != '0) ? times(
      bwd_coef_q, bwd_outer_q ? symbol_outer : symbol_inner
  ) : '0;
  assign correction = bwd_term - fwd_term;

endmodule

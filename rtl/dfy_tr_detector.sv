// Mueller-Muller timing detector on the front-end output.
// The FE samples pass a fixed delay equal to the FFE pipeline plus the DFE, then a
// history that advances on valid samples only, so cursor holds the sample that sat at
// the FFE main tap when the decision now on the error bus was made. The error
// x[n]*d[n-1] - x[n-1]*d[n] is combinational and the loop filter registers it.
module dfy_tr_detector
  import dfy_pkg::*;
#(
    parameter int unsigned ERROR_W = X_W + 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sample_valid,
    input  logic signed [      X_W-1:0] sample_data,
    input  logic        [FFE_POS_W-1:0] main_pos,
    input  logic                        decision_valid,
    input  sym_t                        decision,
    output logic                        det_valid,
    output logic signed [  ERROR_W-1:0] det_error
);

  localparam int unsigned ALIGN_LAT = LAT_TR_DET;
  localparam int unsigned PIPE_DEPTH = ALIGN_LAT - 1;
  localparam int unsigned HIST_DEPTH = (1 << FFE_POS_W) - 1;
  localparam int unsigned TERM_W = X_W + 1;

  logic        [PIPE_DEPTH-1:0] pipe_valid;
  logic signed [       X_W-1:0] pipe_data     [PIPE_DEPTH];
  logic signed [       X_W-1:0] hist_data     [HIST_DEPTH];
  logic signed [       X_W-1:0] cursor;
  logic                         cursor_valid;
  logic signed [       X_W-1:0] cursor_prev;
  sym_t                         decision_prev;
  logic signed [       X_W-1:0] cursor_next;
  logic signed [    TERM_W-1:0] term_now;
  logic signed [    TERM_W-1:0] term_prev;

  function automatic logic signed [TERM_W-1:0] signed_select(input logic signed [X_W-1:0] value,
                                                             input sym_t symbol);
    case (symbol)
      SYM_POS: return TERM_W'(value);
      SYM_NEG: return -TERM_W'(value);
      default: return '0;
    endcase
  endfunction

  // Fixed alignment delay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      for (int k = 0; k < PIPE_DEPTH; k++) pipe_data[k] <= '0;
    end else begin
      pipe_valid   <= {pipe_valid[PIPE_DEPTH-2:0], sample_valid};
      pipe_data[0] <= sample_data;
      for (int k = 1; k < PIPE_DEPTH; k++) pipe_data[k] <= pipe_data[k-1];
    end
  end

  // Valid-sample history behind the aligned sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HIST_DEPTH; k++) hist_data[k] <= '0;
    end else if (pipe_valid[PIPE_DEPTH-1]) begin
      hist_data[0] <= pipe_data[PIPE_DEPTH-1];
      for (int k = 1; k < HIST_DEPTH; k++) hist_data[k] <= hist_data[k-1];
    end
  end

  // Main-tap select
  always_comb begin
    if (main_pos == '0) cursor_next = pipe_data[PIPE_DEPTH-1];
    else cursor_next = hist_data[main_pos-1'b1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor <= '0;
      cursor_valid <= 1'b0;
    end else begin
      cursor <= cursor_next;
      cursor_valid <= pipe_valid[PIPE_DEPTH-1];
    end
  end

  // Mueller-Muller error
  assign det_valid = decision_valid && cursor_valid;
  assign term_now  = signed_select(cursor, decision_prev);
  assign term_prev = signed_select(cursor_prev, decision);
  assign det_error = ERROR_W'(term_now) - ERROR_W'(term_prev);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_prev   <= '0;
      decision_prev <= SYM_ZERO;
    end else if (det_valid) begin
      cursor_prev   <= cursor;
      decision_prev <= decision;
    end
  end

endmodule

// Look-ahead DFE datapath and ternary slicer.
// Stage 1 forms the slicer input for each of the three possible previous decisions, using a
// transposed tail (taps 2 and up) that is finished one symbol ahead. Stage 2 slices all three
// candidates and the registered previous decision picks one, so the decision loop is a mux.
// Every register advances only on valid symbols, so bubbles never disturb the alignment.
module dfy_dfe_core #(
    parameter int unsigned TAPS    = dfy_pkg::DFE_TAPS,
    parameter int unsigned DATA_W  = dfy_pkg::Z_W,
    parameter int unsigned LEVEL_W = dfy_pkg::LEVEL_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic signed [ DATA_W-1:0]             in_data,
    input  logic signed [ DATA_W-1:0]             in_bw,
    input  logic        [   TAPS-1:0][DATA_W-1:0] taps,
    input  logic        [LEVEL_W-1:0]             level,
    output logic                                  out_valid,
    output logic        [        1:0]             out_decision,
    output logic signed [ DATA_W-1:0]             out_slicer_in,
    output logic signed [ DATA_W-1:0]             out_error
);

  localparam int unsigned SUM_W = DATA_W + $clog2(TAPS + 2);
  localparam int unsigned TAIL_LEN = TAPS - 1;
  localparam logic signed [SUM_W-1:0] DataMax = SUM_W'((1 <<< (DATA_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] DataMin = -DataMax - 1;

  // Decision codes match dfy_pkg::sym_t (two's complement of -1, 0, +1)
  localparam logic [1:0] DecZero = 2'b00;
  localparam logic [1:0] DecPos = 2'b01;
  localparam logic [1:0] DecNeg = 2'b11;

  typedef enum logic [1:0] {
    CAND_POS  = 2'd0,
    CAND_ZERO = 2'd1,
    CAND_NEG  = 2'd2
  } cand_e;
  localparam int unsigned NUM_CAND = 3;

  function automatic logic signed [SUM_W-1:0] widen(input logic signed [DATA_W-1:0] value);
    return SUM_W'(value);
  endfunction

  function automatic logic signed [SUM_W-1:0] ternary(input logic signed [DATA_W-1:0] tap,
                                                      input logic [1:0] decision);
    case (decision)
      DecPos:  return widen(tap);
      DecNeg:  return -widen(tap);
      default: return '0;
    endcase
  endfunction

  function automatic logic signed [SUM_W-1:0] clamp(input logic signed [SUM_W-1:0] value);
    if (value > DataMax) return DataMax;
    if (value < DataMin) return DataMin;
    return value;
  endfunction

  logic signed [SUM_W-1:0] tail_q[1:TAIL_LEN];
  logic signed [SUM_W-1:0] cand_q[NUM_CAND];
  logic stage1_valid_q;
  logic [1:0] last_decision;

  logic signed [SUM_W-1:0] level_ext;
  logic signed [SUM_W-1:0] threshold;
  assign level_ext = SUM_W'($unsigned(level));
  assign threshold = SUM_W'($unsigned(level >> 1));

  // Stage 1: candidate slicer inputs
  logic signed [SUM_W-1:0] base;
  logic signed [SUM_W-1:0] tap1;
  assign base = widen(in_data) - widen(in_bw) - tail_q[1];
  assign tap1 = widen(taps[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      for (int c = 0; c < NUM_CAND; c++) begin
        cand_q[c] <= '0;
      end
    end else begin
      stage1_valid_q <= in_valid;
      if (in_valid) begin
        cand_q[CAND_POS]  <= base - tap1;
        cand_q[CAND_ZERO] <= base;
        cand_q[CAND_NEG]  <= base + tap1;
      end
    end
  end

  // Stage 2: slice every candidate
  logic [1:0] cand_decision[NUM_CAND];
  logic signed [SUM_W-1:0] cand_slicer_in[NUM_CAND];
  logic signed [SUM_W-1:0] cand_error[NUM_CAND];

  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      cand_slicer_in[c] = clamp(cand_q[c]);
      if (cand_slicer_in[c] > threshold) begin
        cand_decision[c] = DecPos;
        cand_error[c] = clamp(cand_slicer_in[c] - level_ext);
      end else if (cand_slicer_in[c] < -threshold) begin
        cand_decision[c] = DecNeg;
        cand_error[c] = clamp(cand_slicer_in[c] + level_ext);
      end else begin
        cand_decision[c] = DecZero;
        cand_error[c] = cand_slicer_in[c];
      end
    end
  end

  // Decision loop: the previous decision picks a candidate
  cand_e select;
  logic [1:0] decision;
  always_comb begin
    case (last_decision)
      DecPos:  select = CAND_POS;
      DecNeg:  select = CAND_NEG;
      default: select = CAND_ZERO;
    endcase
  end
  assign decision = cand_decision[select];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      last_decision <= DecZero;
      out_slicer_in <= '0;
      out_error <= '0;
    end else begin
      out_valid <= stage1_valid_q;
      if (stage1_valid_q) begin
        last_decision <= decision;
        out_slicer_in <= DATA_W'(cand_slicer_in[select]);
        out_error <= DATA_W'(cand_error[select]);
      end
    end
  end
  assign out_decision = last_decision;

  // Transposed tail, advanced on each new symbol with the decision just before it. When the
  // previous symbol is still in stage 2 its decision is taken from the mux, not the register.
  logic [1:0] newest_decision;
  assign newest_decision = stage1_valid_q ? decision : last_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 1; j <= TAIL_LEN; j++) begin
        tail_q[j] <= '0;
      end
    end else if (in_valid) begin
      for (int j = 1; j < TAIL_LEN; j++) begin
        tail_q[j] <= tail_q[j+1] + ternary(taps[j], newest_decision);
      end
      tail_q[TAIL_LEN] <= ternary(taps[TAIL_LEN], newest_decision);
    end
  end

endmodule

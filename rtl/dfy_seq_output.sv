// Decision output register with the elastic buffer for master slips.
// A backward slip is delayed to the decision of the first sample taken at the new code, where a zero
// placeholder is sent ahead of that decision and the buffer grows by one. A bubble from a forward slip
// drains one entry instead. The buffer is emptied whenever the output is disabled or would fill.
module dfy_seq_output
  import dfy_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 output_enable,
    input  logic                 in_valid,
    input  sym_t                 in_symbol,
    input  logic                 slip_bwd,
    input  logic [FFE_POS_W-1:0] main_pos,
    output logic                 full,
    output logic [          2:0] occupancy,
    output sym_t                 rx_symbol,
    output logic                 rx_valid
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned SLIP_BASE = LAT_AFE_NOMINAL + LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned SLIP_LINE_LEN = SLIP_BASE + (1 << FFE_POS_W) - 1;
  localparam int unsigned STAGE_LEN = DEPTH + 2;

  logic [SLIP_LINE_LEN-1:0] slip_line;
  logic                     marker;
  logic                     insert;
  logic [              2:0] push_count;
  logic [              2:0] total;
  logic [              2:0] occupancy_next;
  sym_t [        DEPTH-1:0] entries;
  sym_t [    STAGE_LEN-1:0] staged;

  // Slip delay to the first decision at the new code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_line <= '0;
    end else begin
      slip_line <= {slip_line[SLIP_LINE_LEN-2:0], slip_bwd};
    end
  end

  assign marker = slip_line[SLIP_BASE-1+int'(main_pos)];
  assign insert = marker && in_valid;
  assign push_count = {2'b00, in_valid} + {2'b00, insert};
  assign total = occupancy + push_count;
  assign occupancy_next = (total != '0) ? total - 1'b1 : '0;
  assign full = occupancy_next == 3'(DEPTH);

  // Buffer contents followed by this cycle's arrivals
  always_comb begin
    for (int index = 0; index < STAGE_LEN; index++) begin
      if (index < DEPTH && 3'(index) < occupancy) begin
        staged[index] = entries[index];
      end else if (3'(index) == occupancy) begin
        staged[index] = insert ? SYM_ZERO : in_symbol;
      end else begin
        staged[index] = in_symbol;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries   <= '0;
      occupancy <= '0;
      rx_symbol <= SYM_ZERO;
      rx_valid  <= 1'b0;
    end else if (!output_enable || full) begin
      entries   <= '0;
      occupancy <= '0;
      rx_symbol <= SYM_ZERO;
      rx_valid  <= 1'b0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        entries[index] <= staged[index+1];
      end
      occupancy <= occupancy_next;
      rx_symbol <= (total != '0) ? staged[0] : SYM_ZERO;
      rx_valid  <= total != '0;
    end
  end

endmodule

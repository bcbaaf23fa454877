// Gear stepping of one adaptation loop
module dfy_seq_gear
  import dfy_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  gear_table_t                  table_in,
    input  logic                         active,
    input  logic                         restart,
    input  logic                         manual,
    input  logic        [GEAR_IDX_W-1:0] manual_gear,
    output logic        [GEAR_IDX_W-1:0] gear_index,
    output logic        [   SHIFT_W-1:0] shift,
    output logic        [   SHIFT_W-1:0] shift2
);

  localparam int unsigned COUNT_W = DWELL_W + DWELL_UNIT_LOG2;
  localparam logic [GEAR_IDX_W-1:0] LAST_GEAR = GEAR_IDX_W'(GEAR_COUNT - 1);

  logic [GEAR_IDX_W-1:0] gear_q;
  logic [COUNT_W-1:0] dwell_count;
  logic [COUNT_W-1:0] dwell_count_next;
  logic [COUNT_W-1:0] dwell_limit;

  assign gear_index = manual ? manual_gear : gear_q;
  assign dwell_limit = {table_in[gear_q].dwell, DWELL_UNIT_LOG2'(0)};
  assign dwell_count_next = dwell_count + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear_q <= '0;
      dwell_count <= '0;
    end else if (manual || restart) begin
      gear_q <= '0;
      dwell_count <= '0;
    end else if (active && (gear_q != LAST_GEAR)) begin
      if (dwell_count_next >= dwell_limit) begin
        gear_q <= gear_q + 1'b1;
        dwell_count <= '0;
      end else begin
        dwell_count <= dwell_count_next;
      end
    end
  end

  assign shift  = table_in[gear_index].shift;
  assign shift2 = table_in[gear_index].shift2;

endmodule

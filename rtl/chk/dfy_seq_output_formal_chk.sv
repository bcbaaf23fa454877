// Output buffer against a queue model, the simulation side of its proof
module dfy_seq_output_formal_chk
  import dfy_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 output_enable,
    input logic                 in_valid,
    input sym_t                 in_symbol,
    input logic                 slip_bwd,
    input logic [FFE_POS_W-1:0] main_pos,
    input logic                 full,
    input logic [          2:0] occupancy,
    input sym_t                 rx_symbol,
    input logic                 rx_valid
);

  localparam int unsigned SLIP_DELAY = LAT_AFE_NOMINAL + LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned HISTORY_LEN = SLIP_DELAY + (1 << FFE_POS_W) - 1;
  localparam int unsigned KEEP_MAX = 3;
  localparam int unsigned QUEUE_LEN = KEEP_MAX + 2;
  localparam int unsigned COUNT_W = 3;

  // Reference queue
  logic [HISTORY_LEN-1:0] slip_history;
  logic                   marked;
  sym_t                   queue         [QUEUE_LEN];
  logic [    COUNT_W-1:0] count;
  sym_t                   arrived       [QUEUE_LEN];
  logic [    COUNT_W-1:0] arrived_count;
  logic                   model_full;
  logic                   model_valid;
  sym_t                   model_symbol;

  assign marked = slip_history[SLIP_DELAY-1+int'(main_pos)];

  always_comb begin
    arrived = queue;
    arrived_count = count;
    if (in_valid && marked) begin
      arrived[arrived_count] = SYM_ZERO;
      arrived_count = arrived_count + 1'b1;
    end
    if (in_valid) begin
      arrived[arrived_count] = in_symbol;
      arrived_count = arrived_count + 1'b1;
    end
    model_full = arrived_count == COUNT_W'(QUEUE_LEN);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_history <= '0;
      count <= '0;
      model_valid <= 1'b0;
      model_symbol <= SYM_ZERO;
    end else begin
      slip_history <= {slip_history[HISTORY_LEN-2:0], slip_bwd};
      if (!output_enable || model_full || arrived_count == '0) begin
        count <= '0;
        model_valid <= 1'b0;
        model_symbol <= SYM_ZERO;
      end else begin
        for (int k = 0; k < QUEUE_LEN - 1; k++) queue[k] <= arrived[k+1];
        count <= arrived_count - 1'b1;
        model_valid <= 1'b1;
        model_symbol <= arrived[0];
      end
    end
  end

  // Same stream, nothing lost, duplicated or reordered
  a_stream_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid == model_valid);

  a_stream_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) rx_symbol == model_symbol)
  else $error("rx_symbol %0d, queue model %0d", rx_symbol, model_symbol);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == count);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == model_full);

  // A bubble drains one entry instead of reaching rx_valid
  a_bubble_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_enable && !in_valid && occupancy != '0 |=>
      rx_valid && occupancy == $past(
      occupancy
  ) - 1'b1);

  c_placeholder :
  cover property (@(posedge clk) disable iff (!rst_n) output_enable && in_valid && marked);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) output_enable && !in_valid && occupancy != '0);

endmodule

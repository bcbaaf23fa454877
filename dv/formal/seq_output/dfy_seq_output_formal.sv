// Sequencer output buffer against a queue model
module dfy_seq_output_formal
  import dfy_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 output_enable,
    input logic                 in_valid,
    input sym_t                 in_symbol,
    input logic                 slip_bwd,
    input logic [FFE_POS_W-1:0] main_pos
);

  localparam int unsigned SLIP_DELAY = LAT_AFE_NOMINAL + LAT_FE + LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned HISTORY_LEN = SLIP_DELAY + (1 << FFE_POS_W) - 1;
  localparam int unsigned KEEP_MAX = 3;
  localparam int unsigned QUEUE_LEN = KEEP_MAX + 2;
  localparam int unsigned COUNT_W = 3;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Design under proof
  logic               full;
  logic [COUNT_W-1:0] occupancy;
  sym_t               rx_symbol;
  logic               rx_valid;

  dfy_seq_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .output_enable(output_enable),
      .in_valid     (in_valid),
      .in_symbol    (in_symbol),
      .slip_bwd     (slip_bwd),
      .main_pos     (main_pos),
      .full         (full),
      .occupancy    (occupancy),
      .rx_symbol    (rx_symbol),
      .rx_valid     (rx_valid)
  );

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

  // Previous cycle, for the drain check
  logic               bubble_q;
  logic [COUNT_W-1:0] occupancy_q;
  always_ff @(posedge clk) begin
    bubble_q <= rst_n && output_enable && !in_valid && occupancy != '0;
    occupancy_q <= occupancy;
  end

  // Same stream, same occupancy, full exactly when the model fills
  always_comb begin
    if (started) begin
      assert (rx_valid == model_valid);
      assert (rx_symbol == model_symbol);
      assert (occupancy == count);
      assert (occupancy <= COUNT_W'(KEEP_MAX));
      if (rst_n) assert (full == model_full);
      if (bubble_q) begin
        assert (rx_valid);
        assert (occupancy == occupancy_q - 1'b1);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (occupancy == COUNT_W'(KEEP_MAX));
      cover (full && output_enable);
    end
  end

endmodule

// Look-ahead DFE against direct-form feedback at small widths
module dfy_dfe_formal #(
    parameter int unsigned TAPS    = 3,
    parameter int unsigned DATA_W  = 6,
    parameter int unsigned LEVEL_W = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic signed [ DATA_W-1:0]             in_data,
    input logic signed [ DATA_W-1:0]             in_bw,
    input logic        [   TAPS-1:0][DATA_W-1:0] taps_in,
    input logic        [LEVEL_W-1:0]             level_in
);

  localparam int unsigned SUM_W = DATA_W + $clog2(TAPS + 2);
  localparam logic signed [SUM_W-1:0] DataMax = SUM_W'((1 <<< (DATA_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] DataMin = -DataMax - 1;

  // Taps and level are loaded during reset and held while running
  logic [TAPS-1:0][DATA_W-1:0] taps_q;
  logic [LEVEL_W-1:0] level_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taps_q  <= taps_in;
      level_q <= level_in;
    end
  end

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Design under proof
  logic out_valid;
  logic [1:0] out_decision;
  logic signed [DATA_W-1:0] out_slicer_in;
  logic signed [DATA_W-1:0] out_error;

  dfy_dfe_core #(
      .TAPS   (TAPS),
      .DATA_W (DATA_W),
      .LEVEL_W(LEVEL_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_bw        (in_bw),
      .taps         (taps_q),
      .level        (level_q),
      .out_valid    (out_valid),
      .out_decision (out_decision),
      .out_slicer_in(out_slicer_in),
      .out_error    (out_error)
  );

  // Direct-form reference
  logic signed [1:0] history[1:TAPS];
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] z;
  logic signed [SUM_W-1:0] threshold;
  logic signed [1:0] d;
  logic signed [SUM_W-1:0] e;

  always_comb begin
    sum = SUM_W'(in_data) - SUM_W'(in_bw);
    for (int k = 1; k <= TAPS; k++) begin
      if (history[k] == 2'sd1) sum = sum - SUM_W'($signed(taps_q[k-1]));
      else if (history[k] == -2'sd1) sum = sum + SUM_W'($signed(taps_q[k-1]));
    end
    z = (sum > DataMax) ? DataMax : (sum < DataMin) ? DataMin : sum;
    threshold = SUM_W'(level_q >> 1);
    d = (z > threshold) ? 2'sd1 : (z < -threshold) ? -2'sd1 : 2'sd0;
    e = (d == 2'sd1) ? z - SUM_W'(level_q) : (d == -2'sd1) ? z + SUM_W'(level_q) : z;
    e = (e > DataMax) ? DataMax : (e < DataMin) ? DataMin : e;
  end

  logic signed [SUM_W-1:0] ref_sum;
  logic ref_valid[2];
  logic [1:0] ref_decision[2];
  logic signed [DATA_W-1:0] ref_slicer_in[2];
  logic signed [DATA_W-1:0] ref_error[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= TAPS; k++) history[k] <= '0;
      ref_sum <= '0;
      for (int s = 0; s < 2; s++) begin
        ref_valid[s] <= 1'b0;
        ref_decision[s] <= '0;
        ref_slicer_in[s] <= '0;
        ref_error[s] <= '0;
      end
    end else begin
      if (in_valid) begin
        history[1] <= d;
        for (int k = 2; k <= TAPS; k++) history[k] <= history[k-1];
      end
      ref_valid[0] <= in_valid;
      if (in_valid) ref_sum <= sum;
      ref_decision[0] <= d;
      ref_slicer_in[0] <= DATA_W'(z);
      ref_error[0] <= DATA_W'(e);
      ref_valid[1] <= ref_valid[0];
      if (ref_valid[0]) begin
        ref_decision[1] <= ref_decision[0];
        ref_slicer_in[1] <= ref_slicer_in[0];
        ref_error[1] <= ref_error[0];
      end
    end
  end

  // Same valid two clocks later, same decision, slicer input and error
  always_comb begin
    if (started) begin
      assert (out_valid == ref_valid[1]);
      if (ref_valid[1]) begin
        assert (out_decision == ref_decision[1]);
        assert (out_slicer_in == ref_slicer_in[1]);
        assert (out_error == ref_error[1]);
      end
    end
  end

  // Helper invariants for induction. The transposed tail holds the reference's partial
  // sums, and stage 1 holds the reference's unsaturated sum under the right candidate.
  function automatic logic signed [SUM_W-1:0] term(input logic [DATA_W-1:0] tap,
                                                   input logic signed [1:0] decision);
    if (decision == 2'sd1) return SUM_W'($signed(tap));
    if (decision == -2'sd1) return -SUM_W'($signed(tap));
    return '0;
  endfunction

  logic signed [SUM_W-1:0] partial[1:TAPS-1];
  always_comb begin
    for (int j = 1; j < TAPS; j++) begin
      partial[j] = '0;
      for (int k = j + 1; k <= TAPS; k++) begin
        partial[j] = partial[j] + term(taps_q[k-1], history[k-j+1]);
      end
    end
  end

  always_comb begin
    if (started) begin
      assert (u_core.stage1_valid_q == ref_valid[0]);
      for (int j = 1; j < TAPS; j++) begin
        assert (u_core.tail_q[j] == partial[j]);
      end
      if (ref_valid[0]) begin
        assert (u_core.last_decision == history[2]);
        assert (u_core.cand_q[1] - term(taps_q[0], history[2]) == ref_sum);
      end else begin
        assert (u_core.last_decision == history[1]);
      end
    end
  end

endmodule

// Wander-loop step checks: the training step uses the shift floor K1 - 2 from the previous cycle's tail pole
module dfy_fe_wander_chk
  import dfy_pkg::*;
#(
    parameter int unsigned STEP_W = 25
) (
    input logic                           clk,
    input logic                           rst_n,
    input loop_mode_e                     mode,
    input logic        [     SHIFT_W-1:0] shift,
    input logic        [EC_TAIL_K1_W-1:0] tail_k1,
    input logic signed [    SAMPLE_W-1:0] residual,
    input logic                           train_update,
    input logic signed [      STEP_W-1:0] step
);

  localparam int unsigned PRE_SHIFT = BW_ACC_W - SAMPLE_W;

  logic [EC_TAIL_K1_W-1:0] tail_k1_q;
  int unsigned expected_shift;
  int expected_floor;
  longint magnitude;
  longint expected_step;

  // K1 as written one cycle earlier, 0 out of reset as the register is
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_k1_q <= '0;
    end else begin
      tail_k1_q <= tail_k1;
    end
  end

  always_comb begin
    expected_floor = int'(tail_k1_q) - int'(EC_TAIL_WANDER_OCTAVES);
    expected_shift = int'(shift);
    if (expected_floor > int'(expected_shift)) begin
      expected_shift = expected_floor;
    end
    magnitude = (residual < 0) ? -longint'(residual) : longint'(residual);
    magnitude = magnitude * (64'sd1 <<< PRE_SHIFT);
    if (expected_shift != 0) begin
      // nearest on the magnitude, ties up, then the sign
      magnitude = (magnitude + (64'sd1 <<< (expected_shift - 1))) >>> expected_shift;
    end
    expected_step = (residual < 0) ? -magnitude : magnitude;
  end

  a_bw_train_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_update |-> longint'(step) == expected_step);

  a_bw_train_only_in_train :
  assert property (@(posedge clk) disable iff (!rst_n) train_update |-> mode == MODE_TRAIN);

endmodule

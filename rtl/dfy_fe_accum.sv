// Saturating loop accumulator with restart, force and update, in that priority
module dfy_fe_accum
  import dfy_pkg::*;
#(
    parameter int unsigned ACC_W = 24,
    parameter bit ACC_SIGNED = 1'b1,
    parameter int unsigned STEP_W = 24,
    parameter bit STEP_SUBTRACT = 1'b0,
    parameter int unsigned FORCE_SHIFT = 0,
    parameter int unsigned OUT_W = ACC_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [ ACC_W-1:0] reset_value,
    input  logic                     restart,
    input  logic        [ ACC_W-1:0] restart_value,
    input  logic                     force_valid,
    input  logic        [WORD_W-1:0] force_data,
    input  logic                     update,
    input  logic signed [STEP_W-1:0] step,
    output logic        [ OUT_W-1:0] acc,
    output logic                     sat_event
);

  // Sums carry one bit of growth and a sign bit for unsigned accumulators
  localparam int unsigned SUM_W = ((ACC_W > STEP_W) ? ACC_W : STEP_W) + 2;
  localparam int unsigned FORCE_W = ((ACC_W > WORD_W + FORCE_SHIFT) ? ACC_W : WORD_W + FORCE_SHIFT) + 1;
  localparam logic signed [SUM_W-1:0] ACC_MAX =
      ACC_SIGNED ? (SUM_W'(1) <<< (ACC_W - 1)) - 1 : (SUM_W'(1) <<< ACC_W) - 1;
  localparam logic signed [SUM_W-1:0] ACC_MIN = ACC_SIGNED ? -(SUM_W'(1) <<< (ACC_W - 1)) : '0;
  localparam logic signed [FORCE_W-1:0] FORCE_MAX = FORCE_W'(ACC_MAX);
  localparam logic signed [FORCE_W-1:0] FORCE_MIN = FORCE_W'(ACC_MIN);

  logic        [  ACC_W-1:0] acc_q;
  logic signed [  SUM_W-1:0] acc_wide;
  logic signed [  SUM_W-1:0] sum;
  logic signed [FORCE_W-1:0] force_wide;
  logic        [  ACC_W-1:0] sum_clamped;
  logic                      sum_sat;
  logic        [  ACC_W-1:0] force_clamped;
  logic                      force_sat;

  assign acc_wide = ACC_SIGNED ? SUM_W'($signed(acc_q)) : SUM_W'($unsigned(acc_q));
  assign sum = STEP_SUBTRACT ? acc_wide - SUM_W'(step) : acc_wide + SUM_W'(step);
  assign force_wide = FORCE_W'($signed(force_data)) <<< FORCE_SHIFT;

  // update sum
  always_comb begin
    sum_sat = 1'b1;
    if (sum > ACC_MAX) begin
      sum_clamped = ACC_W'(ACC_MAX);
    end else if (sum < ACC_MIN) begin
      sum_clamped = ACC_W'(ACC_MIN);
    end else begin
      sum_clamped = ACC_W'(sum);
      sum_sat = 1'b0;
    end
  end

  // forced value
  always_comb begin
    force_sat = 1'b1;
    if (force_wide > FORCE_MAX) begin
      force_clamped = ACC_W'(FORCE_MAX);
    end else if (force_wide < FORCE_MIN) begin
      force_clamped = ACC_W'(FORCE_MIN);
    end else begin
      force_clamped = ACC_W'(force_wide);
      force_sat = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q <= reset_value;
      sat_event <= 1'b0;
    end else if (restart) begin
      acc_q <= restart_value;
      sat_event <= 1'b0;
    end else if (force_valid) begin
      acc_q <= force_clamped;
      sat_event <= force_sat;
    end else if (update) begin
      acc_q <= sum_clamped;
      sat_event <= sum_sat;
    end else begin
      sat_event <= 1'b0;
    end
  end

  assign acc = acc_q[ACC_W-1-:OUT_W];

endmodule

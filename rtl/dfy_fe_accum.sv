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
  localparam logic signed [SUM_W-1:0] ACC_MAX =
      ACC_SIGNED ? (SUM_W'(1) <<< (ACC_W - 1)) - 1 : (SUM_W'(1) <<< ACC_W) - 1;
  localparam logic signed [SUM_W-1:0] ACC_MIN = ACC_SIGNED ? -(SUM_W'(1) <<< (ACC_W - 1)) : '0;

  logic        [ACC_W-1:0] acc_q;
  logic signed [SUM_W-1:0] acc_wide;
  logic signed [SUM_W-1:0] sum;
  logic        [ACC_W-1:0] sum_clamped;
  logic                    sum_sat;
  logic        [ACC_W-1:0] force_clamped;
  logic                    force_sat;

  assign acc_wide = ACC_SIGNED ? SUM_W'($signed(acc_q)) : SUM_W'($unsigned(acc_q));
  assign sum = STEP_SUBTRACT ? acc_wide - SUM_W'(step) : acc_wide + SUM_W'(step);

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
  dfy_force_clamp #(
      .ACC_W      (ACC_W),
      .ACC_SIGNED (ACC_SIGNED),
      .FORCE_SHIFT(FORCE_SHIFT)
  ) u_force_clamp (
      .force_data(force_data),
      .value     (force_clamped),
      .clamped   (force_sat)
  );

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

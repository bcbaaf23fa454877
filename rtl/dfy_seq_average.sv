// Leaky average with a power-of-two time constant
module dfy_seq_average
  import dfy_pkg::*;
#(
    parameter int unsigned WIDTH = MSE_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] sample,
    input  logic [      3:0] shift,
    input  logic             preset_max,
    input  logic             clear,
    output logic [WIDTH-1:0] average,
    output logic             overflow
);

  localparam int unsigned SHIFT_MAX = 15;
  localparam int unsigned ACC_W = WIDTH + SHIFT_MAX;
  localparam logic [WIDTH-1:0] AVG_MAX = '1;

  logic [ACC_W-1:0] accumulator;
  logic [  ACC_W:0] sum;
  logic [ACC_W-1:0] scaled;
  logic [ACC_W-1:0] preset_value;

  assign scaled = accumulator >> shift;
  assign preset_value = ACC_W'(AVG_MAX) << shift;

  // acc - acc / 2^s + x stays below AVG_MAX * 2^s, so the clamp below only guards a changed shift
  assign sum = {1'b0, accumulator} - {1'b0, scaled} + (ACC_W + 1)'(sample);
  assign overflow = sum[ACC_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator <= '0;
    end else if (clear) begin
      accumulator <= '0;
    end else if (preset_max) begin
      accumulator <= preset_value;
    end else if (in_valid) begin
      accumulator <= overflow ? '1 : sum[ACC_W-1:0];
    end
  end

  // Output clamp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      average <= '0;
    end else if (|scaled[ACC_W-1:WIDTH]) begin
      average <= AVG_MAX;
    end else begin
      average <= scaled[WIDTH-1:0];
    end
  end

endmodule

// Power-of-two loop step: round(value * 2^PRE_SHIFT / 2^shift), halves rounded up
module dfy_loop_step
  import dfy_pkg::*;
#(
    parameter int unsigned IN_W = 14,
    parameter int unsigned PRE_SHIFT = 10,
    parameter int unsigned OUT_W = IN_W + PRE_SHIFT + 1
) (
    input  logic signed [   IN_W-1:0] value,
    input  logic        [SHIFT_W-1:0] shift,
    output logic signed [  OUT_W-1:0] step
);

  localparam int unsigned SCALED_W = IN_W + PRE_SHIFT;

  logic signed [OUT_W-1:0] scaled;
  logic signed [OUT_W-1:0] half;

  always_comb begin
    scaled = OUT_W'(value) <<< PRE_SHIFT;
    half   = '0;
    step   = scaled;
    // Past SCALED_W the quotient lies in [-1/2, 1/2) and rounds to zero
    if (32'(shift) > SCALED_W) begin
      step = '0;
    end else if (shift != '0) begin
      half = OUT_W'(1) <<< (shift - 1'b1);
      step = (scaled + half) >>> shift;
    end
  end

endmodule

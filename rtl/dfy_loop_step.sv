// Power-of-two loop step: value * 2^PRE_SHIFT / 2^shift, rounded to nearest with ties away from zero
module dfy_loop_step
  import dfy_pkg::*;
#(
    parameter int unsigned IN_W = 14,
    parameter int unsigned PRE_SHIFT = 10,
    parameter int unsigned OUT_W = IN_W + PRE_SHIFT + 1,
    parameter int unsigned SHIFT_IN_W = SHIFT_W
) (
    input  logic signed [      IN_W-1:0] value,
    input  logic        [SHIFT_IN_W-1:0] shift,
    output logic signed [     OUT_W-1:0] step
);

  localparam int unsigned SCALED_W = IN_W + PRE_SHIFT;

  logic signed [OUT_W-1:0] scaled;
  logic signed [OUT_W-1:0] bias;

  always_comb begin
    scaled = OUT_W'(value) <<< PRE_SHIFT;
    bias   = '0;
    step   = scaled;
    // Past SCALED_W the quotient lies within +/-1/4 and rounds to zero
    if (32'(shift) > SCALED_W) begin
      step = '0;
    end else if (shift != '0) begin
      // A negative value adds one less than half, so a tie floors away from zero on the same adder.
      // Both biases are decoded from the shift itself, not from shift - 1, which keeps the decrement
      // off the path from the sequencer's shift register.
      if (value[IN_W-1]) begin
        bias = ~({OUT_W{1'b1}} << shift) >> 1;
      end else begin
        bias = (OUT_W'(1) << shift) >> 1;
      end
      step = (scaled + bias) >>> shift;
    end
  end

endmodule

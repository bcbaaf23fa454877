// Force word from the register bank clamped to a loop accumulator
module dfy_force_clamp
  import dfy_pkg::*;
#(
    parameter int unsigned ACC_W = 24,
    parameter bit ACC_SIGNED = 1'b1,
    parameter int unsigned FORCE_SHIFT = 0
) (
    input  logic [WORD_W-1:0] force_data,
    output logic [ ACC_W-1:0] value,
    output logic              clamped
);

  localparam int unsigned WIDE_W = ((ACC_W > WORD_W + FORCE_SHIFT) ? ACC_W : WORD_W + FORCE_SHIFT) + 1;
  localparam logic signed [WIDE_W-1:0] AccMax =
      ACC_SIGNED ? (WIDE_W'(1) <<< (ACC_W - 1)) - 1 : (WIDE_W'(1) <<< ACC_W) - 1;
  localparam logic signed [WIDE_W-1:0] AccMin = ACC_SIGNED ? -(WIDE_W'(1) <<< (ACC_W - 1)) : '0;

  logic signed [WIDE_W-1:0] wide;

  assign wide = WIDE_W'($signed(force_data)) <<< FORCE_SHIFT;

  always_comb begin
    clamped = 1'b1;
    if (wide > AccMax) begin
      value = ACC_W'(AccMax);
    end else if (wide < AccMin) begin
      value = ACC_W'(AccMin);
    end else begin
      value   = ACC_W'(wide);
      clamped = 1'b0;
    end
  end

endmodule

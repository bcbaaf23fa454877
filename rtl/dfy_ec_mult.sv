// Signed multiplier in radix-4 Booth form, combinational. Half as many partial products as the
// plain array, which saves about a third of the cells at these widths.
module dfy_ec_mult #(
    parameter int unsigned A_W = 24,
    parameter int unsigned B_W = 22
) (
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned DIGITS = (B_W + 1) / 2;
  localparam int unsigned PP_W = A_W + 2;

  // Multiplier bits with the implicit zero below and the sign repeated above
  logic [2*DIGITS:0] recoded;

  assign recoded = (2 * DIGITS + 1)'($signed({b, 1'b0}));

  always_comb begin
    product = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      logic signed [PP_W-1:0] partial;
      case (recoded[2*digit+:3])
        3'b001, 3'b010: partial = PP_W'(a);
        3'b011: partial = PP_W'(a) <<< 1;
        3'b100: partial = -(PP_W'(a) <<< 1);
        3'b101, 3'b110: partial = -PP_W'(a);
        default: partial = '0;
      endcase
      product += P_W'(partial) <<< (2 * digit);
    end
  end

endmodule

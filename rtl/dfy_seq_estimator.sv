// MSE and signal level estimators on the error bus.
// The MSE is the leaky average of the squared slicer error (Z^2), the level that of the slicer-input
// magnitude (Z). Both paths have the same three-stage pipeline, so they move together.
module dfy_seq_estimator
  import dfy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [ERR_W-1:0] error,
    input  logic signed [  Z_W-1:0] slicer_in,
    input  logic        [      3:0] average_shift,
    input  logic                    mse_preset,
    output logic        [MSE_W-1:0] mse,
    output logic        [  Z_W-2:0] level,
    output logic                    mse_overflow,
    output logic                    level_overflow
);

  localparam int unsigned SQUARE_W = 2 * ERR_W;
  localparam int unsigned MAG_W = Z_W - 1;
  localparam logic [MSE_W-1:0] MSE_MAX = '1;
  localparam logic [MAG_W-1:0] LEVEL_MAX = '1;

  logic                       valid_q;
  logic                       valid_qq;
  logic signed [   ERR_W-1:0] error_q;
  logic        [     Z_W-1:0] magnitude;
  logic        [   MAG_W-1:0] magnitude_q;
  logic        [   MAG_W-1:0] magnitude_qq;
  logic        [SQUARE_W-1:0] square_q;
  logic        [   MSE_W-1:0] square_sample;

  assign magnitude = slicer_in[Z_W-1] ? Z_W'(-slicer_in) : Z_W'(slicer_in);

  // Input registers, then the square alone in its cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      valid_qq <= 1'b0;
      error_q <= '0;
      magnitude_q <= '0;
      magnitude_qq <= '0;
      square_q <= '0;
    end else begin
      valid_q <= in_valid;
      valid_qq <= valid_q;
      error_q <= error;
      magnitude_q <= magnitude[Z_W-1] ? LEVEL_MAX : magnitude[MAG_W-1:0];
      magnitude_qq <= magnitude_q;
      square_q <= SQUARE_W'(error_q * error_q);
    end
  end

  assign square_sample = (|square_q[SQUARE_W-1:MSE_W]) ? MSE_MAX : square_q[MSE_W-1:0];

  dfy_seq_average #(
      .WIDTH(MSE_W)
  ) u_mse (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_qq),
      .sample    (square_sample),
      .shift     (average_shift),
      .preset_max(mse_preset),
      .clear     (1'b0),
      .average   (mse),
      .overflow  (mse_overflow)
  );

  dfy_seq_average #(
      .WIDTH(MAG_W)
  ) u_level (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_qq),
      .sample    (magnitude_qq),
      .shift     (average_shift),
      .preset_max(1'b0),
      .clear     (1'b0),
      .average   (level),
      .overflow  (level_overflow)
  );

endmodule

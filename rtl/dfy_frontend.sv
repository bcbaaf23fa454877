// Receive front end. The ADC sample is registered, the offset loop's
// estimate is removed, then the echo estimate and the training-mode wander
// correction are subtracted to give the echo residual, and the AGC scales
// the residual into the 10-bit X domain. A master forward slip marks the
// repeated sample invalid, and it travels down the pipeline as a bubble.
module dfy_frontend
  import dfy_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic              [ADC_W-1:0] adc_data,
          dfy_echo_if.fe                 echo,
          dfy_sample_if.fe               sample,
          dfy_err_if.sink                err,
          dfy_loop_if.unit               agc_loop,
          dfy_loop_if.unit               bw_loop,
          dfy_loop_if.unit               ofs_loop,
          dfy_timing_if.fe               timing,
          dfy_cfg_if.fe_unit             cfg
);

  localparam int unsigned ADC_SHIFT = SAMPLE_FRAC;
  localparam logic [ADC_W-1:0] ADC_FULL_POS = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic [ADC_W-1:0] ADC_FULL_NEG = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam int unsigned SUM_W = SAMPLE_W + 2;
  localparam int unsigned PRODUCT_W = SAMPLE_W + AGC_GAIN_W + 1;
  localparam int unsigned PRODUCT_SHIFT = SAMPLE_FRAC + AGC_GAIN_FRAC;
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_HALF = PRODUCT_W'(1) <<< (PRODUCT_SHIFT - 1);
  localparam int unsigned SCALED_W = PRODUCT_W - PRODUCT_SHIFT;
  localparam logic signed [SCALED_W-1:0] X_MAX = (SCALED_W'(1) <<< (X_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] X_MIN = -(SCALED_W'(1) <<< (X_W - 1));
  localparam int unsigned SLIP_DELAY = LAT_AFE_NOMINAL;

  // stage registers, named by the clock after the ADC cycle
  logic signed [ADC_W-1:0] adc_q;
  logic adc_valid_q;
  logic clip_q;
  logic [SLIP_DELAY-1:0] slip_q;
  logic signed [SAMPLE_W-1:0] corrected_q;
  logic corrected_valid_q;
  logic signed [SAMPLE_W-1:0] residual_q;
  logic residual_valid_q;
  logic signed [PRODUCT_W-1:0] product_q;
  logic product_valid_q;
  logic signed [X_W-1:0] x_q;
  logic x_valid_q;

  logic signed [SAMPLE_W-1:0] offset;
  logic signed [SAMPLE_W-1:0] train_correction;
  logic signed [Z_W-1:0] slicer_correction;
  logic [AGC_GAIN_W-1:0] gain;

  logic signed [SUM_W-1:0] corrected_sum;
  logic signed [SUM_W-1:0] residual_sum;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] product_rounded;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [X_W-1:0] x_saturated;

  // adc register, clip flag, bubble
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adc_q <= '0;
      adc_valid_q <= 1'b0;
      clip_q <= 1'b0;
      slip_q <= '0;
    end else begin
      adc_q <= $signed(adc_data);
      adc_valid_q <= !slip_q[SLIP_DELAY-1];
      clip_q <= (adc_data == ADC_FULL_POS) || (adc_data == ADC_FULL_NEG);
      slip_q <= {slip_q[SLIP_DELAY-2:0], timing.slip_fwd};
    end
  end

  assign cfg.adc_clip  = clip_q;

  // offset removal
  assign corrected_sum = (SUM_W'(adc_q) <<< ADC_SHIFT) - SUM_W'(offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_q <= '0;
      corrected_valid_q <= 1'b0;
    end else begin
      corrected_q <= sat_sample(32'(corrected_sum));
      corrected_valid_q <= adc_valid_q;
    end
  end

  dfy_fe_offset u_offset (
      .clk            (clk),
      .rst_n          (rst_n),
      .corrected      (corrected_q),
      .corrected_valid(corrected_valid_q),
      .loop           (ofs_loop),
      .offset         (offset)
  );

  // echo and training-wander subtraction
  assign residual_sum = SUM_W'(corrected_q) - SUM_W'(echo.estimate) - SUM_W'(train_correction);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual_q <= '0;
      residual_valid_q <= 1'b0;
    end else begin
      residual_q <= sat_sample(32'(residual_sum));
      residual_valid_q <= corrected_valid_q;
    end
  end

  assign echo.residual = residual_q;

  dfy_fe_wander u_wander (
      .clk              (clk),
      .rst_n            (rst_n),
      .residual         (residual_q),
      .residual_valid   (residual_valid_q),
      .slicer_level     (cfg.dfe.slicer_level),
      .tail_k1          (cfg.ec.tail_k1),
      .err              (err),
      .loop             (bw_loop),
      .train_correction (train_correction),
      .slicer_correction(slicer_correction)
  );

  assign sample.bw_slicer = slicer_correction;

  // AGC multiply, alone in its cycle
  assign product = PRODUCT_W'(residual_q) * PRODUCT_W'($signed({1'b0, gain}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_q <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_q <= product;
      product_valid_q <= residual_valid_q;
    end
  end

  // round and saturate to X
  always_comb begin
    product_rounded = product_q + PRODUCT_HALF;
    scaled = SCALED_W'(product_rounded >>> PRODUCT_SHIFT);
    if (scaled > X_MAX) begin
      x_saturated = X_W'(X_MAX);
    end else if (scaled < X_MIN) begin
      x_saturated = X_W'(X_MIN);
    end else begin
      x_saturated = X_W'(scaled);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_q <= '0;
      x_valid_q <= 1'b0;
    end else begin
      x_q <= x_saturated;
      x_valid_q <= product_valid_q;
    end
  end

  dfy_fe_agc u_agc (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample      (x_q),
      .sample_valid(x_valid_q),
      .err         (err),
      .loop        (agc_loop),
      .fe_cfg      (cfg.fe),
      .gain        (gain)
  );

  assign sample.data  = x_q;
  assign sample.valid = x_valid_q;

endmodule

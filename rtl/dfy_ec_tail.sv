// Echo tail section: a one-pole shift-and-add recursion u on the symbol just past the last tap,
// scaled by the adapted gain g and added to the estimate. The recursion has no multiplier in its
// loop. The product g * u and the gradient e * u each sit alone in a pipeline stage, and a delay
// line of u keeps the tail state of the error's sample for g's delayed LMS update. g's error is
// bounded at a few times its own running mean magnitude, so a burst such as a far end that starts
// inside echo training cannot throw g off.
module dfy_ec_tail
  import dfy_pkg::*;
#(
    parameter int unsigned TAIL_W   = 26,
    parameter int unsigned ERROR_W  = SAMPLE_W,
    parameter int unsigned LINE_LEN = 28
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [EC_TAIL_K1_W-1:0] k1,
    input  logic        [EC_TAIL_K2_W-1:0] k2,
    input  logic                           add,
    input  sym_t                           symbol,
    output logic signed [      TAIL_W-1:0] tail_term,
    // gradient
    input  logic signed [     ERROR_W-1:0] error,
    input  logic                           error_valid,
    input  logic                           train,
    input  logic        [   FFE_POS_W-1:0] main_pos,
    input  logic                           bubble,
    input  logic        [     SHIFT_W-1:0] shift,
    // gain
    input  logic                           adapt_en,
    input  logic                           leak_here,
    input  logic signed [   EC_COEF_W-1:0] leak_amount,
    input  logic                           restart,
    input  logic                           force_valid,
    input  logic signed [   EC_COEF_W-1:0] force_value,
    input  logic                           snap_req,
    output logic signed [   EC_COEF_W-1:0] gain,
    output logic signed [   EC_COEF_W-1:0] gain_kept,
    output logic signed [  EC_CHAIN_W-1:0] gain_round,
    output logic                           gain_sat,
    output logic signed [   EC_COEF_W-1:0] gain_shadow,
    output logic                           gain_sat_q
);

  localparam int unsigned U_W = EC_TAIL_U_W;
  localparam int unsigned PRODUCT_FRAC = 4;
  localparam int unsigned ROUND_DROP = EC_TAIL_U_FRAC - PRODUCT_FRAC;
  localparam int unsigned UR_W = U_W - ROUND_DROP;
  localparam int unsigned PRODUCT_W = EC_COEF_W + UR_W;
  localparam int unsigned TAIL_DROP = EC_COEF_FRAC + PRODUCT_FRAC - EC_CHAIN_FRAC;
  localparam int unsigned GRADIENT_W = ERROR_W + UR_W;
  localparam int unsigned GAIN_W = EC_COEF_W + EC_TAIL_GAIN_EXTRA;
  localparam int unsigned STEP_W = GAIN_W + 1;
  localparam int unsigned STEP_SHIFT = EC_COEF_FRAC + EC_TAIL_GAIN_EXTRA - PRODUCT_FRAC;
  localparam int unsigned WIDE_W = GRADIENT_W + STEP_SHIFT + 1;
  localparam int unsigned RAW_W = GAIN_W + 2;
  localparam int unsigned TRAIN_ENTRY = LAT_FE_RESIDUAL + 1;
  localparam int unsigned TRACK_ENTRY = LAT_FE + LAT_FFE_PIPE + LAT_DFE + 1;
  localparam int unsigned ENTRY_W = $clog2(LINE_LEN + 1);
  localparam int unsigned WHOLE_W = UR_W - PRODUCT_FRAC;
  localparam int unsigned LENGTH_W = $clog2(WHOLE_W + 1);
  localparam int unsigned GAIN_SHIFT_MAX = GRADIENT_W + STEP_SHIFT;
  localparam int unsigned GAIN_SHIFT_W = $clog2(GAIN_SHIFT_MAX + 1);
  localparam int unsigned SUM_SHIFT_W = GAIN_SHIFT_W + 1;
  localparam int unsigned MEAN_W = ERROR_W + EC_TAIL_LEVEL_SHIFT;
  localparam int unsigned BOUND_W = MEAN_W - EC_TAIL_LEVEL_SHIFT + EC_TAIL_CLIP_SHIFT;
  localparam logic [MEAN_W-1:0] LevelReset = MEAN_W'(1) << (MEAN_W - 1);
  localparam logic signed [U_W-1:0] One = U_W'(1) <<< EC_TAIL_U_FRAC;
  localparam logic signed [TAIL_W-1:0] TailMax = {1'b0, {(TAIL_W - 1) {1'b1}}};
  localparam logic signed [TAIL_W-1:0] TailMin = {1'b1, {(TAIL_W - 1) {1'b0}}};
  localparam logic signed [STEP_W-1:0] StepMax = {1'b0, {(STEP_W - 1) {1'b1}}};
  localparam logic signed [STEP_W-1:0] StepMin = {1'b1, {(STEP_W - 1) {1'b0}}};
  localparam logic signed [GAIN_W-1:0] GainMax = {1'b0, {(GAIN_W - 1) {1'b1}}};
  localparam logic signed [GAIN_W-1:0] GainMin = {1'b1, {(GAIN_W - 1) {1'b0}}};

  if (TRACK_ENTRY + (1 << FFE_POS_W) > LINE_LEN) begin : g_line_check
    $error("dfy_ec_tail delay line shorter than the tracking lag");
  end

  if (EC_TAIL_NORM_TRAIN > EC_TAIL_SHIFT_MARGIN) begin : g_offset_check
    $error("dfy_ec_tail step offset larger than the shift margin");
  end

  // Recursion: u - sign(u) ceil(|u| / 2^k1) +/- sign(u) floor(|u| / 2^k2) + symbol.
  // Both shifted terms are an arithmetic shift plus a sticky correction, which rounds them so
  // that u reaches exactly zero after the input stops.
  logic signed [U_W-1:0] state_q;
  logic signed [U_W-1:0] first_shifted;
  logic signed [U_W-1:0] second_shifted;
  logic first_sticky;
  logic second_sticky;
  logic second_on;
  logic negative;
  logic signed [U_W-1:0] first_term;
  logic signed [U_W-1:0] second_term;
  logic signed [U_W-1:0] input_term;
  logic signed [U_W-1:0] state_next;

  assign negative = state_q[U_W-1];
  assign second_on = 32'(k2) > 32'(k1);
  assign first_shifted = state_q >>> k1;
  assign second_shifted = state_q >>> k2;
  assign first_sticky = |(state_q & ((U_W'(1) << k1) - 1'b1));
  assign second_sticky = |(state_q & ((U_W'(1) << k2) - 1'b1));
  assign first_term = first_shifted + U_W'(!negative && first_sticky);
  assign second_term = !second_on ? '0 :
      add ? second_shifted + U_W'(negative && second_sticky) :
      -(second_shifted + U_W'(negative && second_sticky));

  always_comb begin
    case (symbol)
      SYM_POS: input_term = One;
      SYM_NEG: input_term = -One;
      default: input_term = '0;
    endcase
  end

  assign state_next = (k1 == '0) ? '0 : state_q - first_term + second_term + input_term;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

  // Rounded state for the product and the gradient
  logic signed [UR_W-1:0] rounded_q;
  logic signed [ U_W-1:0] round_sum;

  assign round_sum = state_q + (U_W'(1) <<< (ROUND_DROP - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounded_q <= '0;
    end else begin
      rounded_q <= UR_W'(round_sum >>> ROUND_DROP);
    end
  end

  // Tail term: g times rounded u, then rounded to the chain format and clamped
  logic signed [PRODUCT_W-1:0] product_q;
  logic signed [PRODUCT_W-1:0] product_sum;
  logic signed [PRODUCT_W-TAIL_DROP-1:0] product_scaled;

  logic signed [PRODUCT_W-1:0] product;

  dfy_ec_mult #(
      .A_W(EC_COEF_W),
      .B_W(UR_W)
  ) u_product (
      .a      (gain),
      .b      (rounded_q),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_q <= '0;
    end else begin
      product_q <= product;
    end
  end

  assign product_sum = product_q + (PRODUCT_W'(1) <<< (TAIL_DROP - 1));
  assign product_scaled = (PRODUCT_W - TAIL_DROP)'(product_sum >>> TAIL_DROP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_term <= '0;
    end else if (product_scaled > (PRODUCT_W - TAIL_DROP)'(TailMax)) begin
      tail_term <= TailMax;
    end else if (product_scaled < (PRODUCT_W - TAIL_DROP)'(TailMin)) begin
      tail_term <= TailMin;
    end else begin
      tail_term <= TAIL_W'(product_scaled);
    end
  end

  // Delay line of the rounded state: entry j holds it from j cycles ago
  logic signed [UR_W-1:0] line_q[1:LINE_LEN];
  logic [ENTRY_W-1:0] entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 1; j <= LINE_LEN; j++) line_q[j] <= '0;
    end else begin
      line_q[1] <= rounded_q;
      for (int j = 2; j <= LINE_LEN; j++) line_q[j] <= line_q[j-1];
    end
  end

  assign entry = train ? ENTRY_W'(TRAIN_ENTRY) :
      ENTRY_W'(TRACK_ENTRY) + ENTRY_W'(main_pos) + ENTRY_W'(bubble);

  // Gradient pipeline: operands, product, scaled step
  logic signed [ERROR_W-1:0] error_q;
  logic signed [UR_W-1:0] regressor_q;
  logic [SHIFT_W-1:0] shift1_q;
  logic [SHIFT_W-1:0] cap1_q;
  logic [EC_TAIL_K1_W-1:0] floor1_q;
  logic train1_q;
  logic [GAIN_SHIFT_W-1:0] shift2_q;
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;
  logic signed [GRADIENT_W-1:0] gradient_q;
  logic signed [STEP_W-1:0] step_q;

  // Error bound of g. The level is the running mean of the bounded magnitudes with
  // EC_TAIL_LEVEL_SHIFT fraction bits. It starts at its top after reset and restart, so nothing
  // is clipped until it has seen the errors. Since it averages bounded values, a burst can raise it
  // by at most 3/256 per error, and a lasting rise of the error still takes it along within a few
  // hundred errors.
  logic [MEAN_W-1:0] level_q;
  logic [BOUND_W-1:0] level_bound;
  logic [BOUND_W-1:0] bound;
  logic [ERROR_W-1:0] error_magnitude;
  logic signed [ERROR_W-1:0] error_bounded;
  logic [ERROR_W-1:0] kept_magnitude;
  logic signed [MEAN_W:0] level_delta;
  logic signed [MEAN_W:0] level_step;

  assign level_bound = BOUND_W'(level_q >> (EC_TAIL_LEVEL_SHIFT - EC_TAIL_CLIP_SHIFT));
  assign bound = (level_bound < BOUND_W'(EC_TAIL_CLIP_MIN)) ? BOUND_W'(EC_TAIL_CLIP_MIN) : level_bound;
  assign error_magnitude = error[ERROR_W-1] ? ERROR_W'(-error) : ERROR_W'(error);

  // A clipped error is below 2^(ERROR_W-1) in magnitude, so its bound fits the error's width
  always_comb begin
    if (BOUND_W'(error_magnitude) <= bound) begin
      error_bounded = error;
    end else if (error[ERROR_W-1]) begin
      error_bounded = -ERROR_W'(bound);
    end else begin
      error_bounded = ERROR_W'(bound);
    end
  end

  assign kept_magnitude = error_q[ERROR_W-1] ? ERROR_W'(-error_q) : ERROR_W'(error_q);
  assign level_delta = $signed(
      {1'b0, kept_magnitude, EC_TAIL_LEVEL_SHIFT'(0)}
  ) - $signed(
      {1'b0, level_q}
  );
  assign level_step = level_delta >>> EC_TAIL_LEVEL_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      level_q <= LevelReset;
    end else if (valid1_q) begin
      level_q <= MEAN_W'($signed({1'b0, level_q}) + level_step);
    end
  end

  logic signed [GRADIENT_W-1:0] gradient;

  dfy_ec_mult #(
      .A_W(UR_W),
      .B_W(ERROR_W)
  ) u_gradient (
      .a      (regressor_q),
      .b      (error_q),
      .product(gradient)
  );

  // Step shift from the regressor's bit length, in parallel with the gradient multiply. A shift
  // past GAIN_SHIFT_MAX always rounds the step to zero, so it is limited there.
  logic [UR_W-1:0] magnitude;
  logic [WHOLE_W-1:0] whole;
  logic [LENGTH_W-1:0] length;
  logic [SUM_SHIFT_W-1:0] power;
  logic [SUM_SHIFT_W-1:0] normalized;
  logic [SUM_SHIFT_W-1:0] offset;
  logic [GAIN_SHIFT_W-1:0] step_shift;

  assign magnitude = regressor_q[UR_W-1] ? UR_W'(-regressor_q) : UR_W'(regressor_q);
  assign whole = WHOLE_W'(magnitude >> PRODUCT_FRAC);

  always_comb begin
    length = '0;
    for (int i = 0; i < WHOLE_W; i++) begin
      if (whole[i]) length = LENGTH_W'(i + 1);
    end
  end

  // Regularized normalization: below the floor |u| counts as typical
  assign power = ((SUM_SHIFT_W'(length) << 1) < SUM_SHIFT_W'(floor1_q)) ? SUM_SHIFT_W'(floor1_q) :
      SUM_SHIFT_W'(length) << 1;
  assign normalized = SUM_SHIFT_W'(shift1_q) + power +
      (train1_q ? '0 : SUM_SHIFT_W'(EC_TAIL_NORM_TRACK));
  assign offset = train1_q ? SUM_SHIFT_W'(EC_TAIL_NORM_TRAIN) : '0;

  // The cap is at least EC_TAIL_SHIFT_MARGIN, which is not below the training offset, so
  // normalized - offset is only formed when it is not negative.
  always_comb begin
    if (normalized < SUM_SHIFT_W'(cap1_q) + offset) begin
      step_shift = GAIN_SHIFT_W'(cap1_q);
    end else if (normalized > SUM_SHIFT_W'(GAIN_SHIFT_MAX) + offset) begin
      step_shift = GAIN_SHIFT_W'(GAIN_SHIFT_MAX);
    end else begin
      step_shift = GAIN_SHIFT_W'(normalized - offset);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= '0;
      regressor_q <= '0;
      shift1_q <= '0;
      cap1_q <= '0;
      floor1_q <= '0;
      train1_q <= 1'b0;
      shift2_q <= '0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      gradient_q <= '0;
    end else begin
      error_q <= error_bounded;
      regressor_q <= line_q[entry];
      shift1_q <= shift;
      cap1_q <= SHIFT_W'(32'(k1) + EC_TAIL_SHIFT_MARGIN);
      floor1_q <= (k1 > EC_TAIL_K1_W'(EC_TAIL_NORM_FLOOR)) ? k1 - EC_TAIL_K1_W'(EC_TAIL_NORM_FLOOR) : '0;
      train1_q <= train;
      valid1_q <= error_valid;
      gradient_q <= gradient;
      shift2_q <= step_shift;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  // Step: gradient * 2^(18 - shift) in the accumulator's LSBs, clamped
  logic signed [WIDE_W-1:0] step_wide;

  dfy_loop_step #(
      .IN_W      (GRADIENT_W),
      .PRE_SHIFT (STEP_SHIFT),
      .OUT_W     (WIDE_W),
      .SHIFT_IN_W(GAIN_SHIFT_W)
  ) u_step (
      .value(gradient_q),
      .shift(shift2_q),
      .step (step_wide)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (step_wide > WIDE_W'(StepMax)) begin
      step_q <= StepMax;
    end else if (step_wide < WIDE_W'(StepMin)) begin
      step_q <= StepMin;
    end else begin
      step_q <= STEP_W'(step_wide);
    end
  end

  // Gain: update or leak, saturate, restart, force. The accumulator carries extra fraction bits
  // below g, because the normalized step is often far below one LSB of g. The leak amount is
  // subtracted at the accumulator's LSB, not at g's, so g leaks 2^EC_TAIL_GAIN_EXTRA times more
  // slowly than a tap. In tracking g's restoring force is thousands of times weaker than a tap's,
  // and a leak at the taps' rate would pull it to a small part of its trained value.
  logic tail_on;
  logic leak_gain;
  logic update_gain;
  logic signed [GAIN_W-1:0] accumulator_q;
  logic signed [GAIN_W-1:0] accumulator_kept;
  logic signed [RAW_W-1:0] increment;
  logic signed [RAW_W-1:0] raw;

  assign gain = accumulator_q[GAIN_W-1:EC_TAIL_GAIN_EXTRA];
  assign tail_on = k1 != '0;
  assign leak_gain = leak_here && tail_on;
  assign update_gain = adapt_en && valid3_q && tail_on && !leak_gain;
  assign increment = leak_gain ? -RAW_W'(leak_amount) : update_gain ? RAW_W'(step_q) : '0;
  assign raw = RAW_W'(accumulator_q) + increment;
  assign gain_sat = (raw > RAW_W'(GainMax)) || (raw < RAW_W'(GainMin));

  always_comb begin
    if (restart) begin
      accumulator_kept = '0;
    end else if (gain_sat) begin
      accumulator_kept = raw[RAW_W-1] ? GainMin : GainMax;
    end else begin
      accumulator_kept = GAIN_W'(raw);
    end
  end

  assign gain_kept = accumulator_kept[GAIN_W-1:EC_TAIL_GAIN_EXTRA];

  // g as it will load, in the chain's format, for a backward slip. A second sum carries the
  // rounding constant beside g's own, so the rounding does not wait behind g's update.
  localparam int unsigned ROUND_AT = EC_TAIL_GAIN_EXTRA + EC_COEF_FRAC - EC_CHAIN_FRAC;
  localparam logic signed [EC_CHAIN_W-1:0] RoundMax =
      ec_chain_round(GainMax[GAIN_W-1:EC_TAIL_GAIN_EXTRA]);
  localparam logic signed [EC_CHAIN_W-1:0] RoundMin =
      ec_chain_round(GainMin[GAIN_W-1:EC_TAIL_GAIN_EXTRA]);
  logic signed [RAW_W-1:0] raw_half;
  logic signed [RAW_W-ROUND_AT-1:0] rounded;
  logic [ROUND_AT-1:0] unused_round_low;

  assign raw_half = RAW_W'(accumulator_q) + RAW_W'(1 << (ROUND_AT - 1)) + increment;
  assign {rounded, unused_round_low} = raw_half;

  always_comb begin
    if (restart) begin
      gain_round = '0;
    end else if (gain_sat) begin
      gain_round = raw[RAW_W-1] ? RoundMin : RoundMax;
    end else if (rounded > (RAW_W - ROUND_AT)'(EC_CHAIN_MAX)) begin
      gain_round = EC_CHAIN_MAX;
    end else begin
      gain_round = EC_CHAIN_W'(rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator_q <= '0;
      gain_sat_q <= 1'b0;
    end else begin
      accumulator_q <= force_valid ? {force_value, EC_TAIL_GAIN_EXTRA'(0)} : accumulator_kept;
      gain_sat_q <= gain_sat && !restart && !force_valid;
    end
  end

  // Snapshot shadow, data only like the taps' shadow
  always_ff @(posedge clk) begin
    if (rst_n && snap_req) begin
      gain_shadow <= gain;
    end
  end

endmodule

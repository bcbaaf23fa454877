// Digital AGC loop. TRAIN compares the output magnitude with the level
// target, TRACK uses the slicer error times the decision. Both errors are
// expressed in Z units, scaled by the step and registered, so the gain
// register changes two clocks after the error is seen. The gain is the
// top AGC_GAIN_W bits of an unsigned accumulator that the multiplier reads
// directly.
module dfy_fe_agc
  import dfy_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic signed     [       X_W-1:0] sample,
    input  logic                             sample_valid,
           dfy_err_if.sink                   err,
           dfy_loop_if.unit                  loop,
    input  fe_cfg_t                          fe_cfg,
    output logic            [AGC_GAIN_W-1:0] gain
);

  localparam int unsigned AGC_ACC_W = 24;
  localparam int unsigned ACC_FRAC = AGC_ACC_W - AGC_GAIN_W;
  // Z-unit error scaled so that an error of one slicer level (512) moves
  // the gain by 2^-shift
  localparam int unsigned LEVEL_LOG2 = 9;
  localparam int unsigned ERROR_PRE_SHIFT = ACC_FRAC + AGC_GAIN_FRAC - LEVEL_LOG2;
  localparam int unsigned LEVEL_ERROR_SCALE = 2;
  localparam int unsigned ERROR_W = ERR_W + 1;
  localparam int unsigned STEP_W = ERROR_W + ERROR_PRE_SHIFT + 1;

  logic signed [X_W+1:0] magnitude;
  logic signed [X_W+1:0] level_error;
  logic signed [ERROR_W-1:0] loop_error;
  logic loop_error_valid;
  logic signed [STEP_W-1:0] step;
  logic signed [STEP_W-1:0] step_q;
  logic step_valid_q;
  logic update;
  logic first_cycle_q;
  logic reload;
  logic [AGC_ACC_W-1:0] reload_value;
  logic [WORD_W-1:0] read_data_q;

  // loop error in Z units
  always_comb begin
    magnitude = sample[X_W-1] ? -(X_W + 2)'(sample) : (X_W + 2)'(sample);
    level_error = magnitude - (X_W + 2)'($signed({1'b0, fe_cfg.agc_target}));
    loop_error = '0;
    loop_error_valid = 1'b0;
    case (loop.mode)
      MODE_TRAIN: begin
        loop_error = ERROR_W'(level_error) <<< LEVEL_ERROR_SCALE;
        loop_error_valid = sample_valid;
      end
      MODE_TRACK, MODE_TRACK_FD: begin
        case (err.decision)
          SYM_POS: loop_error = ERROR_W'(err.error);
          SYM_NEG: loop_error = -ERROR_W'(err.error);
          default: loop_error = '0;
        endcase
        loop_error_valid = err.valid;
      end
      MODE_HOLD: loop_error_valid = 1'b0;
      default:   loop_error_valid = 1'b0;
    endcase
  end

  // step, registered to keep the shifter and the accumulator apart
  dfy_loop_step #(
      .IN_W     (ERROR_W),
      .PRE_SHIFT(ERROR_PRE_SHIFT),
      .OUT_W    (STEP_W)
  ) u_step (
      .value(loop_error),
      .shift(loop.shift),
      .step (step)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
      step_valid_q <= 1'b0;
    end else begin
      step_q <= step;
      step_valid_q <= loop_error_valid && !loop.freeze && !loop.restart;
    end
  end

  // gain accumulator
  assign update = step_valid_q && (loop.mode != MODE_HOLD) && !loop.freeze;

  // The first cycle after reset reloads the programmed initial gain, which
  // a block reset may only have made valid at the same edge as ours.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

  assign reload = fe_cfg.agc_force_en || loop.restart || first_cycle_q;
  assign reload_value = fe_cfg.agc_force_en ? {fe_cfg.agc_force_gain, ACC_FRAC'(0)} :
      {fe_cfg.agc_gain_init, ACC_FRAC'(0)};

  dfy_fe_accum #(
      .ACC_W        (AGC_ACC_W),
      .ACC_SIGNED   (1'b0),
      .STEP_W       (STEP_W),
      .STEP_SUBTRACT(1'b1),
      .FORCE_SHIFT  (ACC_FRAC),
      .OUT_W        (AGC_GAIN_W)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_value  ({AGC_GAIN_INIT_DEF, ACC_FRAC'(0)}),
      .restart      (reload),
      .restart_value(reload_value),
      .force_valid  (loop.force_valid),
      .force_data   (loop.force_data),
      .update       (update),
      .step         (step_q),
      .acc          (gain),
      .sat_event    (loop.sat_event)
  );

  // live gain readback, 1024 = 1.0 as in the gain registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= WORD_W'(gain);
    end
  end

  assign loop.read_data = read_data_q;

endmodule

// Baseline-wander loop with two corrections. In TRAIN the echo residual
// drives the front-end correction, which is subtracted together with the
// echo estimate. In TRACK the slicer error drives the slicer correction,
// which the DFE subtracts in its slicer-input sum, so neither the AGC nor
// the FFE is inside that loop. Each correction holds while the other mode
// or HOLD is active. For force and read, index bit 0 selects the slicer
// correction (0) or the front-end correction (1). The slicer correction
// stops moving outward at 3/8 of the slicer level, because a correction
// near a whole level turns a silent line into a constant decision with a
// small error, which the sequencer would qualify as a link. With the echo
// tail section on, the training shift is at least K1 - 2, because a wander
// loop far above the coupling corner takes the slow error that the tail
// gain adapts on.
module dfy_fe_wander
  import dfy_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic signed     [    SAMPLE_W-1:0] residual,
    input  logic                               residual_valid,
    input  logic            [     LEVEL_W-1:0] slicer_level,
    input  logic            [EC_TAIL_K1_W-1:0] tail_k1,
           dfy_err_if.sink                     err,
           dfy_loop_if.unit                    loop,
    output logic signed     [    SAMPLE_W-1:0] train_correction,
    output logic signed     [         Z_W-1:0] slicer_correction
);

  localparam int unsigned ACC_FRAC = BW_ACC_W - SAMPLE_W;
  localparam int unsigned STEP_W = SAMPLE_W + ACC_FRAC + 1;
  localparam int unsigned SEL_SLICER = 0;
  localparam int unsigned SEL_TRAIN = 1;
  localparam int unsigned LIMIT_W = BW_ACC_W + 2;

  logic track_mode;
  logic train_mode;
  logic [SHIFT_W-1:0] train_floor;
  logic [SHIFT_W-1:0] train_floor_q;
  logic floor_select;
  logic train_update;
  logic slicer_update;
  logic signed [STEP_W-1:0] train_step;
  logic signed [STEP_W-1:0] shift_step;
  logic signed [STEP_W-1:0] floor_step;
  logic signed [STEP_W-1:0] slicer_step;
  logic [1:0] force_select;
  logic [1:0] sat_select;
  logic [BW_ACC_W-1:0] train_acc;
  logic [BW_ACC_W-1:0] slicer_acc;
  logic sat_any;
  logic signed [LIMIT_W-1:0] slicer_limit;
  logic signed [LIMIT_W-1:0] slicer_wide;
  logic slicer_high;
  logic slicer_low;
  logic slicer_outward;
  logic [WORD_W-1:0] read_data_q;

  assign track_mode = (loop.mode == MODE_TRACK) || (loop.mode == MODE_TRACK_FD);
  assign train_mode = loop.mode == MODE_TRAIN;
  assign train_update = train_mode && !loop.freeze && residual_valid;
  assign slicer_update = track_mode && !loop.freeze && err.valid && !slicer_outward;

  // slicer correction limit, 3/8 of the level in accumulator units
  assign slicer_limit = (LIMIT_W'(slicer_level) <<< (ACC_FRAC - 2)) +
      (LIMIT_W'(slicer_level) <<< (ACC_FRAC - 3));
  assign slicer_wide = LIMIT_W'($signed(slicer_acc));
  assign slicer_high = slicer_wide >= slicer_limit;
  assign slicer_low = slicer_wide <= -slicer_limit;
  assign slicer_outward = (slicer_high && (err.error > 0)) || (slicer_low && (err.error < 0));

  // training shift floor from the tail pole, none with the tail section off
  always_comb begin
    if (32'(tail_k1) <= EC_TAIL_WANDER_OCTAVES) begin
      train_floor = '0;
    end else begin
      train_floor = SHIFT_W'(32'(tail_k1) - EC_TAIL_WANDER_OCTAVES);
    end
  end

  // We register the floor to keep the configuration input off the update path. The training step is
  // scaled at the loop shift and at the floor at once, and the compare only picks a result, so it stays
  // off the path from loop.shift too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_floor_q <= '0;
    end else begin
      train_floor_q <= train_floor;
    end
  end

  assign floor_select = loop.shift < train_floor_q;

  // training step
  dfy_loop_step #(
      .IN_W     (SAMPLE_W),
      .PRE_SHIFT(ACC_FRAC),
      .OUT_W    (STEP_W)
  ) u_shift_step (
      .value(residual),
      .shift(loop.shift),
      .step (shift_step)
  );

  dfy_loop_step #(
      .IN_W     (SAMPLE_W),
      .PRE_SHIFT(ACC_FRAC),
      .OUT_W    (STEP_W)
  ) u_floor_step (
      .value(residual),
      .shift(train_floor_q),
      .step (floor_step)
  );

  assign train_step = floor_select ? floor_step : shift_step;

  // Slicer step. Each correction has its own scaler, which keeps the mode off both update paths.
  dfy_loop_step #(
      .IN_W     (ERR_W),
      .PRE_SHIFT(ACC_FRAC),
      .OUT_W    (STEP_W)
  ) u_slicer_step (
      .value(err.error),
      .shift(loop.shift),
      .step (slicer_step)
  );

  always_comb begin
    force_select = '0;
    force_select[loop.force_index[0]] = loop.force_valid;
  end

  dfy_fe_accum #(
      .ACC_W     (BW_ACC_W),
      .ACC_SIGNED(1'b1),
      .STEP_W    (STEP_W)
  ) u_train_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_value  ('0),
      .restart      (loop.restart),
      .restart_value('0),
      .force_valid  (force_select[SEL_TRAIN]),
      .force_data   (loop.force_data),
      .update       (train_update),
      .step         (train_step),
      .acc          (train_acc),
      .sat_event    (sat_select[SEL_TRAIN])
  );

  dfy_fe_accum #(
      .ACC_W     (BW_ACC_W),
      .ACC_SIGNED(1'b1),
      .STEP_W    (STEP_W)
  ) u_slicer_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_value  ('0),
      .restart      (loop.restart),
      .restart_value('0),
      .force_valid  (force_select[SEL_SLICER]),
      .force_data   (loop.force_data),
      .update       (slicer_update),
      .step         (slicer_step),
      .acc          (slicer_acc),
      .sat_event    (sat_select[SEL_SLICER])
  );

  assign train_correction = train_acc[BW_ACC_W-1-:SAMPLE_W];
  assign slicer_correction = slicer_acc[BW_ACC_W-1-:Z_W];
  assign sat_any = |sat_select;

  // live state readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (loop.read_index[0]) begin
      read_data_q <= WORD_W'($signed(train_acc));
    end else begin
      read_data_q <= WORD_W'($signed(slicer_acc));
    end
  end

  assign loop.read_data = read_data_q;
  assign loop.sat_event = sat_any;

endmodule

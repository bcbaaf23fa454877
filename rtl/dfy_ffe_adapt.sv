// FFE coefficient adaptation. Delayed sign-data LMS: the error of each
// output is paired with the signs of the samples that produced it, which a
// short sign line rebuilds LAT_FFE_PIPE + LAT_DFE clocks behind the input.
// The error is selected and scaled once and registered, then every tap
// adds or subtracts it, with leakage, in the next clock. The main tap is
// rewritten with the anchored value every clock, so no update, force or
// restart can move it.
module dfy_ffe_adapt
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = FFE_TAPS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sample_valid,
    input  logic signed     [       X_W-1:0] sample_data,
           dfy_err_if.sink                   err,
           dfy_loop_if.unit                  loop,
    input  ffe_cfg_t                         ffe_cfg,
    output logic signed     [FFE_COEF_W-1:0] coef        [TAPS]
);

  localparam int unsigned ACC_SHIFT = FFE_ACC_W - FFE_COEF_W;
  localparam int unsigned ALIGN_DELAY = LAT_FFE_PIPE + LAT_DFE;
  // A Z error of one slicer level (512) moves a coefficient by 2^-shift
  localparam int unsigned LEVEL_LOG2 = 9;
  localparam int unsigned ERROR_PRE_SHIFT = FFE_COEF_FRAC + ACC_SHIFT - LEVEL_LOG2;
  localparam int unsigned STEP_W = ERR_W + ERROR_PRE_SHIFT + 1;
  localparam int unsigned SUM_W = ((FFE_ACC_W > STEP_W) ? FFE_ACC_W : STEP_W) + 2;
  localparam logic signed [SUM_W-1:0] ACC_MAX = (SUM_W'(1) <<< (FFE_ACC_W - 1)) - 1;
  localparam logic signed [SUM_W-1:0] ACC_MIN = -(SUM_W'(1) <<< (FFE_ACC_W - 1));
  localparam int unsigned LEAK_CNT_W = $bits(ffe_cfg.leak_interval);
  localparam int unsigned INDEX_W = (TAPS > 1) ? $clog2(TAPS) : 1;

  typedef struct packed {
    logic valid;
    logic positive;
    logic negative;
  } sign_t;

  sign_t align_q[ALIGN_DELAY];
  sign_t sign_q[TAPS];

  logic aligned_valid;
  logic signed [ERR_W-1:0] loop_error;
  logic error_valid;
  logic signed [STEP_W-1:0] step;
  logic signed [STEP_W-1:0] step_q;
  logic step_valid_q;
  logic active;
  logic leak_tick;
  logic leak_now;
  logic [LEAK_CNT_W-1:0] leak_count_q;
  logic [LEAK_CNT_W-1:0] leak_count_next;
  logic leak_due_q;
  logic [SHIFT_W-1:0] leak_shift_q;
  logic signed [FFE_ACC_W-1:0] main_acc;

  logic signed [FFE_ACC_W-1:0] acc_q[TAPS];
  logic signed [FFE_ACC_W-1:0] shadow_q[TAPS];
  logic signed [STEP_W-1:0] increment[TAPS];
  logic signed [FFE_ACC_W-1:0] leak[TAPS];
  logic signed [SUM_W-1:0] sum[TAPS];
  logic signed [FFE_ACC_W-1:0] sum_clamped[TAPS];
  logic [TAPS-1:0] sum_sat;
  logic [TAPS-1:0] anchored;
  logic [TAPS-1:0] forced;
  logic signed [FFE_ACC_W-1:0] force_clamped;
  logic force_sat;
  logic sat_event_q;
  logic [WORD_W-1:0] read_data_q;

  // sample signs, delayed to meet the error bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ALIGN_DELAY; stage++) begin
        align_q[stage] <= '0;
      end
    end else begin
      align_q[0].valid <= sample_valid;
      align_q[0].positive <= (sample_data > 0);
      align_q[0].negative <= (sample_data < 0);
      for (int stage = 1; stage < ALIGN_DELAY; stage++) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        sign_q[tap] <= '0;
      end
    end else if (aligned_valid) begin
      sign_q[0] <= align_q[ALIGN_DELAY-1];
      for (int tap = 1; tap < TAPS; tap++) begin
        sign_q[tap] <= sign_q[tap-1];
      end
    end
  end

  assign aligned_valid = align_q[ALIGN_DELAY-1].valid;

  // error select: outer-point error while training, slicer error tracking
  always_comb begin
    loop_error  = err.error;
    error_valid = err.valid && aligned_valid && !loop.freeze;
    case (loop.mode)
      MODE_TRAIN: begin
        if ((err.decision != SYM_POS) && (err.decision != SYM_NEG)) begin
          loop_error = '0;
        end
      end
      MODE_TRACK, MODE_TRACK_FD: loop_error = err.error;
      default: error_valid = 1'b0;
    endcase
  end

  dfy_loop_step #(
      .IN_W     (ERR_W),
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
      step_valid_q <= error_valid && !loop.restart;
    end
  end

  assign active = step_valid_q && (loop.mode != MODE_HOLD) && !loop.freeze;

  // The leakage settings are registered, and the interval is compared with the next count a clock
  // ahead, so the coefficient update path starts at flops. A new setting takes effect a clock later.
  assign leak_tick = active && leak_due_q;
  assign leak_now = leak_tick && (leak_shift_q != '0);

  always_comb begin
    leak_count_next = leak_count_q;
    if (loop.restart || leak_tick) begin
      leak_count_next = '0;
    end else if (active) begin
      leak_count_next = leak_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leak_count_q <= '0;
      leak_due_q   <= 1'b0;
      leak_shift_q <= '0;
    end else begin
      leak_count_q <= leak_count_next;
      leak_due_q   <= 32'(leak_count_next) + 1 >= 32'(ffe_cfg.leak_interval);
      leak_shift_q <= ffe_cfg.leak_shift;
    end
  end

  // forced value
  dfy_force_clamp #(
      .ACC_W      (FFE_ACC_W),
      .ACC_SIGNED (1'b1),
      .FORCE_SHIFT(0)
  ) u_force_clamp (
      .force_data(loop.force_data),
      .value     (force_clamped),
      .clamped   (force_sat)
  );

  assign main_acc = {ffe_cfg.main_value, ACC_SHIFT'(0)};

  // per-tap update: sign-data step and leakage, saturated
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      anchored[tap] = (32'(ffe_cfg.main_pos) == tap);
      forced[tap]   = loop.force_valid && (32'(loop.force_index) == tap);
      if (sign_q[tap].positive) begin
        increment[tap] = -step_q;
      end else if (sign_q[tap].negative) begin
        increment[tap] = step_q;
      end else begin
        increment[tap] = '0;
      end
      leak[tap] = '0;
      if (leak_now) begin
        leak[tap] = acc_q[tap] >>> leak_shift_q;
      end
      sum[tap] = SUM_W'(acc_q[tap]) + SUM_W'(increment[tap]) - SUM_W'(leak[tap]);
      sum_sat[tap] = 1'b1;
      if (sum[tap] > ACC_MAX) begin
        sum_clamped[tap] = FFE_ACC_W'(ACC_MAX);
      end else if (sum[tap] < ACC_MIN) begin
        sum_clamped[tap] = FFE_ACC_W'(ACC_MIN);
      end else begin
        sum_clamped[tap] = FFE_ACC_W'(sum[tap]);
        sum_sat[tap] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        acc_q[tap] <= anchored[tap] ? main_acc : '0;
      end
      sat_event_q <= 1'b0;
    end else begin
      sat_event_q <= 1'b0;
      for (int tap = 0; tap < TAPS; tap++) begin
        if (anchored[tap]) begin
          acc_q[tap] <= main_acc;
        end else if (loop.restart) begin
          acc_q[tap] <= '0;
        end else if (forced[tap]) begin
          acc_q[tap] <= force_clamped;
          if (force_sat) begin
            sat_event_q <= 1'b1;
          end
        end else if (active) begin
          acc_q[tap] <= sum_clamped[tap];
          if (sum_sat[tap]) begin
            sat_event_q <= 1'b1;
          end
        end
      end
    end
  end

  // snapshot shadow and registered readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        shadow_q[tap] <= '0;
      end
    end else if (loop.snap_req) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        shadow_q[tap] <= acc_q[tap];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (32'(loop.read_index) < TAPS) begin
      read_data_q <= WORD_W'(shadow_q[loop.read_index[INDEX_W-1:0]]);
    end else begin
      read_data_q <= '0;
    end
  end

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      coef[tap] = acc_q[tap][FFE_ACC_W-1-:FFE_COEF_W];
    end
  end

  assign loop.read_data = read_data_q;
  assign loop.sat_event = sat_event_q;

endmodule

// Delayed-LMS adaptation of the DFE taps from the slicer error and past decisions.
// The rounded, shifted error is registered with a copy of the decision history, and the
// taps are updated one cycle later. Force, restart, leakage, freeze and the snapshot shadow
// with its registered readback live here too.
module dfy_dfe_adapt
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = DFE_TAPS
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  err_valid,
    input  sym_t                                  err_decision,
    input  logic signed [     ERR_W-1:0]          err_error,
    input  loop_mode_e                            mode,
    input  logic        [   SHIFT_W-1:0]          shift,
    input  logic                                  restart,
    input  logic                                  freeze,
    input  logic                                  force_valid,
    input  logic        [COEF_IDX_W-1:0]          force_index,
    input  logic        [    WORD_W-1:0]          force_data,
    input  logic                                  snap_req,
    input  logic        [COEF_IDX_W-1:0]          read_index,
    input  logic        [   SHIFT_W-1:0]          leak_shift,
    input  logic        [          15:0]          leak_interval,
    output logic        [      TAPS-1:0][Z_W-1:0] taps,
    output logic        [    WORD_W-1:0]          read_data,
    output logic                                  sat_event
);

  localparam int unsigned ACC_W = DFE_ACC_W;
  localparam int unsigned FRAC = DFE_COEF_FRAC;
  localparam int unsigned INC_W = ERR_W + FRAC;
  localparam int unsigned STEP_W = INC_W + 1;
  localparam int unsigned SUM_W = ACC_W + 2;
  localparam int unsigned TAP_IDX_W = $clog2(TAPS);
  localparam logic signed [SUM_W-1:0] AccMax = SUM_W'((1 <<< (ACC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] AccMin = -AccMax - 1;

  logic signed [ACC_W-1:0] acc_q[TAPS];
  logic signed [ACC_W-1:0] shadow_q[TAPS];
  sym_t history_q[1:TAPS];
  sym_t regressor_q[1:TAPS];
  logic signed [INC_W-1:0] inc_q;
  logic inc_valid_q;
  logic [15:0] leak_count_q;

  // Error scaling: 2^-shift in Z units
  logic signed [STEP_W-1:0] step;
  logic unused_step_sign;
  logic signed [INC_W-1:0] step_kept;

  dfy_loop_step #(
      .IN_W     (ERR_W),
      .PRE_SHIFT(FRAC)
  ) u_step (
      .value(err_error),
      .shift(shift),
      .step (step)
  );

  // A step fits INC_W bits at every shift, and the scaler's top bit only repeats the sign
  assign {unused_step_sign, step_kept} = step;

  // Decision history and the registered increment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      inc_q <= '0;
      for (int k = 1; k <= TAPS; k++) begin
        history_q[k]   <= SYM_ZERO;
        regressor_q[k] <= SYM_ZERO;
      end
    end else begin
      inc_valid_q <= err_valid && !restart;
      if (err_valid) begin
        inc_q <= step_kept;
        for (int k = 1; k <= TAPS; k++) begin
          regressor_q[k] <= history_q[k];
        end
        history_q[1] <= err_decision;
        for (int k = 2; k <= TAPS; k++) begin
          history_q[k] <= history_q[k-1];
        end
      end
    end
  end

  // Update enable and leakage interval
  logic update;
  logic leak_now;
  logic leak_due;
  assign leak_due = 17'(leak_count_q) + 17'd1 >= 17'(leak_interval);
  assign update   = inc_valid_q && (mode != MODE_HOLD) && !freeze && !restart;
  assign leak_now = update && (leak_shift != '0) && leak_due;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      leak_count_q <= '0;
    end else if (update) begin
      if (leak_due) begin
        leak_count_q <= '0;
      end else begin
        leak_count_q <= leak_count_q + 16'd1;
      end
    end
  end

  // Force word saturated to the accumulator range
  logic signed [ACC_W-1:0] force_value;
  logic force_clamped;

  dfy_force_clamp #(
      .ACC_W      (ACC_W),
      .ACC_SIGNED (1'b1),
      .FORCE_SHIFT(0)
  ) u_force_clamp (
      .force_data(force_data),
      .value     (force_value),
      .clamped   (force_clamped)
  );

  // Tap sums before saturation
  logic signed [SUM_W-1:0] sum[TAPS];
  logic [TAPS-1:0] clipped;
  logic [TAPS-1:0] forced;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      sum[k] = SUM_W'(acc_q[k]);
      case (regressor_q[k+1])
        SYM_POS: sum[k] = sum[k] + SUM_W'(inc_q);
        SYM_NEG: sum[k] = sum[k] - SUM_W'(inc_q);
        default: ;
      endcase
      if (leak_now) begin
        sum[k] = sum[k] - SUM_W'(acc_q[k] >>> leak_shift);
      end
      forced[k]  = force_valid && (force_index == COEF_IDX_W'(k));
      clipped[k] = update && !forced[k] && ((sum[k] > AccMax) || (sum[k] < AccMin));
    end
  end

  // Accumulators: restart clears, a force wins over both
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) begin
        acc_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < TAPS; k++) begin
        if (forced[k]) begin
          acc_q[k] <= force_value;
        end else if (restart) begin
          acc_q[k] <= '0;
        end else if (update) begin
          if (sum[k] > AccMax) begin
            acc_q[k] <= ACC_W'(AccMax);
          end else if (sum[k] < AccMin) begin
            acc_q[k] <= ACC_W'(AccMin);
          end else begin
            acc_q[k] <= ACC_W'(sum[k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_event <= 1'b0;
    end else begin
      sat_event <= (|clipped) || ((|forced) && force_clamped);
    end
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    assign taps[k] = acc_q[k][ACC_W-1-:Z_W];
  end

  // Snapshot shadow and readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
      for (int k = 0; k < TAPS; k++) begin
        shadow_q[k] <= '0;
      end
    end else begin
      if (snap_req) begin
        for (int k = 0; k < TAPS; k++) begin
          shadow_q[k] <= acc_q[k];
        end
      end
      if (32'(read_index) < TAPS) begin
        read_data <= WORD_W'(shadow_q[read_index[TAP_IDX_W-1:0]]);
      end else begin
        read_data <= '0;
      end
    end
  end

endmodule

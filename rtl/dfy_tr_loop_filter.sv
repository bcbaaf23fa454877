// Proportional-integral loop filter and modular phase register of the timing loop.
// The first stage scales the detector error by 2^-kp_shift and 2^-ki_shift, the
// second adds them to the phase and the frequency. The phase wraps modulo one UI and
// only the frequency saturates, at its full range or at the programmed limit. While the
// slew limiter holds the code against the phase, the frequency holds and the phase leaks
// toward the code instead of winding up.
module dfy_tr_loop_filter
  import dfy_pkg::*;
#(
    parameter int unsigned ERROR_W = X_W + 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              det_valid,
    input  logic signed [        ERROR_W-1:0] det_error,
    input  logic                              update_en,
    input  logic        [        SHIFT_W-1:0] kp_shift,
    input  logic        [        SHIFT_W-1:0] ki_shift,
    input  logic        [TR_FREQ_LIMIT_W-1:0] freq_limit,
    input  logic                              clear_int,
    input  logic                              cold_start,
    input  logic                              phase_load,
    input  logic                              code_held,
    input  logic        [           PI_W-1:0] pi_code,
    input  logic        [           PI_W-1:0] code_next,
    output logic        [           PI_W-1:0] phase_code,
    output logic signed [         FREQ_W-1:0] freq,
    output logic                              sat_event
);

  localparam int unsigned STEP_FRAC_W = PHASE_FRAC_W + FREQ_FRAC_W;
  localparam int unsigned PHASE_ACC_W = PI_W + STEP_FRAC_W;
  localparam int unsigned SCALED_W = ERROR_W + STEP_FRAC_W;
  localparam int unsigned PROP_W = PHASE_ACC_W;
  localparam logic signed [SCALED_W-1:0] PROP_MAX = SCALED_W'((64'sd1 <<< (PROP_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] PROP_MIN = -SCALED_W'(64'sd1 <<< (PROP_W - 1));
  localparam logic signed [SCALED_W-1:0] INC_MAX = SCALED_W'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] INC_MIN = -SCALED_W'(64'sd1 <<< (FREQ_W - 1));
  localparam logic signed [FREQ_W:0] FREQ_MAX = (FREQ_W + 1)'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [FREQ_W:0] FREQ_MIN = -(FREQ_W + 1)'(64'sd1 <<< (FREQ_W - 1));

  logic signed [   SCALED_W-1:0] scaled;
  logic signed [   SCALED_W-1:0] prop_full;
  logic signed [   SCALED_W-1:0] inc_full;
  logic                          prop_sat;
  logic                          inc_sat;
  logic                          step_en;
  logic signed [     PROP_W-1:0] prop_q;
  logic signed [     FREQ_W-1:0] inc_q;
  logic                          step_sat_q;

  logic        [PHASE_ACC_W-1:0] phase;
  logic                          freq_clear;
  logic                          freq_hold;
  logic signed [PHASE_ACC_W-1:0] deviation;
  logic signed [PHASE_ACC_W-1:0] leak_full;
  logic signed [PHASE_ACC_W-1:0] leak;
  logic signed [PHASE_ACC_W-1:0] advance;
  logic signed [       FREQ_W:0] freq_sum;
  logic signed [       FREQ_W:0] freq_high;
  logic signed [       FREQ_W:0] freq_low;
  logic                          freq_sat;

  // Stage 1: gain shifts
  assign step_en   = det_valid && update_en;
  assign scaled    = SCALED_W'(det_error) <<< STEP_FRAC_W;
  assign prop_full = scaled >>> kp_shift;
  assign inc_full  = scaled >>> ki_shift;
  assign prop_sat  = (prop_full > PROP_MAX) || (prop_full < PROP_MIN);
  assign inc_sat   = (inc_full > INC_MAX) || (inc_full < INC_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prop_q     <= '0;
      inc_q      <= '0;
      step_sat_q <= 1'b0;
    end else if (step_en) begin
      if (prop_full > PROP_MAX) prop_q <= PROP_W'(PROP_MAX);
      else if (prop_full < PROP_MIN) prop_q <= PROP_W'(PROP_MIN);
      else prop_q <= PROP_W'(prop_full);
      if (inc_full > INC_MAX) inc_q <= FREQ_W'(INC_MAX);
      else if (inc_full < INC_MIN) inc_q <= FREQ_W'(INC_MIN);
      else inc_q <= FREQ_W'(inc_full);
      step_sat_q <= prop_sat || inc_sat;
    end else begin
      prop_q     <= '0;
      inc_q      <= '0;
      step_sat_q <= 1'b0;
    end
  end

  // Stage 2: frequency integrator
  assign freq_clear = clear_int || cold_start;
  assign freq_hold  = phase_load || code_held;
  assign freq_sum   = (FREQ_W + 1)'(freq) + (FREQ_W + 1)'(inc_q);

  // Programmed limit, or the full range for a limit of 0
  always_comb begin
    if (freq_limit == '0) begin
      freq_high = FREQ_MAX;
      freq_low  = FREQ_MIN;
    end else begin
      freq_high = (FREQ_W + 1)'({freq_limit, TR_FREQ_LIMIT_SHIFT'(0)});
      freq_low  = -(FREQ_W + 1)'({freq_limit, TR_FREQ_LIMIT_SHIFT'(0)});
    end
  end

  assign freq_sat = (freq_sum > freq_high) || (freq_sum < freq_low);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq <= '0;
    end else if (freq_clear) begin
      freq <= '0;
    end else if (!freq_hold) begin
      if (freq_sum > freq_high) freq <= FREQ_W'(freq_high);
      else if (freq_sum < freq_low) freq <= FREQ_W'(freq_low);
      else freq <= FREQ_W'(freq_sum);
    end
  end

  // Stage 2: modular phase, with the leak toward a held code
  assign deviation = {phase[PHASE_ACC_W-1-:PI_W] - pi_code, phase[STEP_FRAC_W-1:0]};
  assign leak_full = deviation >>> kp_shift;
  assign leak = code_held ? leak_full : '0;
  assign advance = code_held ? '0 : PHASE_ACC_W'(freq);

  always_ff @(posedge clk) begin
    if (!rst_n || phase_load || cold_start) begin
      phase <= {code_next, STEP_FRAC_W'(0)};
    end else begin
      phase <= phase + advance + PHASE_ACC_W'(prop_q) - leak;
    end
  end

  // Round to the nearest code, so the dead band is the same width on both sides
  assign phase_code = phase[PHASE_ACC_W-1-:PI_W] + PI_W'(phase[STEP_FRAC_W-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) sat_event <= 1'b0;
    else sat_event <= step_sat_q || (freq_sat && !freq_clear && !freq_hold);
  end

endmodule

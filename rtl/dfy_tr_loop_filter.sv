// Proportional-integral loop filter and modular phase register of the timing loop.
// The first stage scales the detector error by 2^-kp_shift and 2^-ki_shift, the second adds
// them to the phase and the frequency, which is clipped to a window around the frequency held
// before the loop last started to integrate, or around 0 after clear_int. In full-duplex tracking
// the phase becomes a reference that moves by the slave's frequency, and a filtered error moves
// the reference by one code when it leaves the dead band, at once or after a dwell. Each such step
// nudges the slave's frequency one clock later, and the master's frequency holds.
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
    input  logic                              full_duplex,
    input  logic                              role_master,
    input  logic                              freeze,
    input  logic        [        SHIFT_W-1:0] kp_shift,
    input  logic        [        SHIFT_W-1:0] ki_shift,
    input  logic        [TR_FREQ_LIMIT_W-1:0] freq_limit,
    input  logic        [ TR_DEAD_BAND_W-1:0] dead_band,
    input  logic                              clear_int,
    input  logic                              cold_start,
    input  logic                              phase_load,
    input  logic                              code_held,
    input  logic        [           PI_W-1:0] pi_code,
    input  logic        [           PI_W-1:0] code_next,
    output logic        [           PI_W-1:0] phase_code,
    output logic signed [         FREQ_W-1:0] freq,
    output logic                              sat_event,
    output logic                              filtered_sat_event
);

  localparam int unsigned STEP_FRAC_W = PHASE_FRAC_W + FREQ_FRAC_W;
  localparam int unsigned PHASE_ACC_W = PI_W + STEP_FRAC_W;
  localparam int unsigned SCALED_W = ERROR_W + STEP_FRAC_W;
  localparam int unsigned PROP_W = PHASE_ACC_W;
  localparam int unsigned FILTERED_SUM_W = PHASE_ACC_W + 2;
  localparam int unsigned ROUNDED_W = PI_W + 1;
  localparam logic signed [SCALED_W-1:0] PROP_MAX = SCALED_W'((64'sd1 <<< (PROP_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] PROP_MIN = -SCALED_W'(64'sd1 <<< (PROP_W - 1));
  localparam logic signed [SCALED_W-1:0] INC_MAX = SCALED_W'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] INC_MIN = -SCALED_W'(64'sd1 <<< (FREQ_W - 1));
  localparam logic signed [FREQ_W+1:0] FREQ_MAX = (FREQ_W + 2)'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [FREQ_W+1:0] FREQ_MIN = -(FREQ_W + 2)'(64'sd1 <<< (FREQ_W - 1));
  localparam logic signed [FILTERED_SUM_W-1:0] FILTERED_MAX =
      FILTERED_SUM_W'((64'sd1 <<< (PHASE_ACC_W - 1)) - 1);
  localparam logic signed [FILTERED_SUM_W-1:0] FILTERED_MIN =
      -FILTERED_SUM_W'(64'sd1 <<< (PHASE_ACC_W - 1));
  localparam logic signed [FREQ_W-1:0] NUDGE = FREQ_W'(TR_FREQ_NUDGE);
  localparam logic [TR_BAND_DWELL_W-1:0] DWELL_LAST = TR_BAND_DWELL_W'(TR_BAND_DWELL - 1);

  logic signed [       SCALED_W-1:0] scaled;
  logic signed [       SCALED_W-1:0] prop_full;
  logic signed [       SCALED_W-1:0] inc_full;
  logic                              prop_sat;
  logic                              inc_sat;
  logic                              step_en;
  logic signed [         PROP_W-1:0] prop_q;
  logic        [        SHIFT_W-1:0] kp_q;
  logic signed [         FREQ_W-1:0] inc_q;
  logic                              step_sat_q;

  logic        [    PHASE_ACC_W-1:0] phase;
  logic                              freq_clear;
  logic                              freq_hold;
  logic signed [         FREQ_W-1:0] freq_step;
  logic                              centre_follow;
  logic signed [         FREQ_W-1:0] centre;
  logic signed [         FREQ_W+1:0] limit;
  logic signed [         FREQ_W+1:0] freq_sum;
  logic signed [         FREQ_W+1:0] window_high;
  logic signed [         FREQ_W+1:0] window_low;
  logic signed [         FREQ_W+1:0] freq_high;
  logic signed [         FREQ_W+1:0] freq_low;
  logic                              freq_sat;
  logic signed [    PHASE_ACC_W-1:0] deviation;
  logic signed [    PHASE_ACC_W-1:0] leak_full;
  logic signed [    PHASE_ACC_W-1:0] leak;
  logic signed [    PHASE_ACC_W-1:0] advance;

  logic                              duplex_q;
  logic                              duplex_first;
  logic                              duplex_run;
  logic signed [    PHASE_ACC_W-1:0] entry_error;
  logic signed [    PHASE_ACC_W-1:0] filtered_error;
  logic signed [ FILTERED_SUM_W-1:0] filtered_sum;
  logic                              filtered_sat;
  logic signed [      ROUNDED_W-1:0] level;
  logic signed [        ROUNDED_W:0] level_wide;
  logic signed [        ROUNDED_W:0] band;
  logic signed [        ROUNDED_W:0] band_far;
  logic                              over_up;
  logic                              over_down;
  logic                              far_up;
  logic                              far_down;
  logic                              same_side;
  logic                              dwell_done;
  logic                              step_up;
  logic                              step_down;
  logic signed [    PHASE_ACC_W-1:0] reference_step;
  logic        [TR_BAND_DWELL_W-1:0] dwell_count;
  logic                              dwell_up;
  logic                              nudge_up;
  logic                              nudge_down;
  logic                              nudge_due;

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
      if (full_duplex) inc_q <= '0;
      else if (inc_full > INC_MAX) inc_q <= FREQ_W'(INC_MAX);
      else if (inc_full < INC_MIN) inc_q <= FREQ_W'(INC_MIN);
      else inc_q <= FREQ_W'(inc_full);
      step_sat_q <= prop_sat || (inc_sat && !full_duplex);
    end else begin
      prop_q     <= '0;
      inc_q      <= '0;
      step_sat_q <= 1'b0;
    end
  end

  // Stage 2: frequency integrator
  // cold_start and clear_int clear the frequency, its window centre and a pending nudge in both
  // roles. The integral step is zero after a full-duplex cycle, so the nudge takes its place
  // without the mode on the adder input.
  assign freq_clear = cold_start || clear_int;
  assign nudge_due  = full_duplex && !role_master && (nudge_up || nudge_down);
  assign freq_hold  = phase_load || (full_duplex ? !nudge_due : code_held);

  always_comb begin
    if (nudge_up) freq_step = NUDGE;
    else if (nudge_down) freq_step = -NUDGE;
    else freq_step = inc_q;
  end

  assign freq_sum = (FREQ_W + 2)'(freq) + (FREQ_W + 2)'(freq_step);

  // Clip window around the held frequency
  assign centre_follow = !update_en || full_duplex;

  always_ff @(posedge clk) begin
    if (!rst_n || freq_clear) centre <= '0;
    else if (centre_follow) centre <= freq;
  end

  assign limit = (FREQ_W + 2)'({freq_limit, TR_FREQ_LIMIT_SHIFT'(0)});
  assign window_high = (FREQ_W + 2)'(centre) + limit;
  assign window_low = (FREQ_W + 2)'(centre) - limit;

  always_comb begin
    if (freq_limit == '0 || window_high > FREQ_MAX) freq_high = FREQ_MAX;
    else freq_high = window_high;
    if (freq_limit == '0 || window_low < FREQ_MIN) freq_low = FREQ_MIN;
    else freq_low = window_low;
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

  // Full-duplex dead band: rounded filtered error against the band
  always_ff @(posedge clk) begin
    if (!rst_n) duplex_q <= 1'b0;
    else duplex_q <= full_duplex;
  end

  assign duplex_first = full_duplex && !duplex_q;
  assign duplex_run = full_duplex && !duplex_first && !freeze;
  assign level = ROUNDED_W'($signed(
      filtered_error[PHASE_ACC_W-1-:PI_W]
  )) + ROUNDED_W'({1'b0, filtered_error[STEP_FRAC_W-1]});
  assign level_wide = (ROUNDED_W + 1)'(level);
  assign band = $signed((ROUNDED_W + 1)'(dead_band));
  assign band_far = band + (ROUNDED_W + 1)'(1);
  assign over_up = level_wide > band;
  assign over_down = level_wide < -band;
  assign far_up = level_wide > band_far;
  assign far_down = level_wide < -band_far;
  assign same_side = (dwell_count != '0) && (dwell_up ? over_up : over_down);
  assign dwell_done = same_side && (dwell_count == DWELL_LAST);
  assign step_up = duplex_run && over_up && (far_up || dwell_done);
  assign step_down = duplex_run && over_down && (far_down || dwell_done);

  // Dwell count, held with the filtered error while frozen
  always_ff @(posedge clk) begin
    if (!rst_n || cold_start || !full_duplex || duplex_first || step_up || step_down) begin
      dwell_count <= '0;
      dwell_up    <= 1'b0;
    end else if (freeze) begin
      dwell_count <= dwell_count;
      dwell_up    <= dwell_up;
    end else if (over_up || over_down) begin
      dwell_count <= same_side ? dwell_count + 1'b1 : TR_BAND_DWELL_W'(1);
      dwell_up    <= over_up;
    end else begin
      dwell_count <= '0;
      dwell_up    <= 1'b0;
    end
  end

  // Slave frequency nudge, registered to keep the step decision off the frequency adder
  always_ff @(posedge clk) begin
    if (!rst_n || freq_clear) begin
      nudge_up   <= 1'b0;
      nudge_down <= 1'b0;
    end else begin
      nudge_up   <= step_up && !role_master;
      nudge_down <= step_down && !role_master;
    end
  end

  // Full-duplex filtered error: leaky filter of the steps, one code out per reference step. The
  // leak takes the registered shift, the one prop_q was scaled with, to keep kp_shift off this path.
  always_ff @(posedge clk) begin
    if (!rst_n) kp_q <= '0;
    else kp_q <= kp_shift;
  end

  always_comb begin
    if (step_up) reference_step = PHASE_ACC_W'(1) <<< STEP_FRAC_W;
    else if (step_down) reference_step = -(PHASE_ACC_W'(1) <<< STEP_FRAC_W);
    else reference_step = '0;
  end

  assign filtered_sum = FILTERED_SUM_W'(filtered_error) + FILTERED_SUM_W'(prop_q) -
      FILTERED_SUM_W'(filtered_error >>> kp_q) - FILTERED_SUM_W'(reference_step);
  assign filtered_sat = duplex_run && !cold_start &&
      ((filtered_sum > FILTERED_MAX) || (filtered_sum < FILTERED_MIN));

  // Entry carries the rest of the phase over, against the code of the same edge
  assign entry_error = {phase[PHASE_ACC_W-1-:PI_W] - code_next, phase[STEP_FRAC_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start || !full_duplex) filtered_error <= '0;
    else if (duplex_first) filtered_error <= entry_error;
    else if (freeze) filtered_error <= filtered_error;
    else if (filtered_sum > FILTERED_MAX) filtered_error <= PHASE_ACC_W'(FILTERED_MAX);
    else if (filtered_sum < FILTERED_MIN) filtered_error <= PHASE_ACC_W'(FILTERED_MIN);
    else filtered_error <= PHASE_ACC_W'(filtered_sum);
  end

  // Stage 2: modular phase, with the leak toward a held code outside full duplex
  assign deviation = {phase[PHASE_ACC_W-1-:PI_W] - pi_code, phase[STEP_FRAC_W-1:0]};
  assign leak_full = deviation >>> kp_shift;
  assign leak = code_held ? leak_full : '0;
  assign advance = code_held ? '0 : PHASE_ACC_W'(freq);

  always_ff @(posedge clk) begin
    if (!rst_n || phase_load || cold_start || duplex_first) begin
      phase <= {code_next, STEP_FRAC_W'(0)};
    end else if (full_duplex) begin
      phase <= phase + (role_master ? '0 : PHASE_ACC_W'(freq)) + reference_step;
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

  always_ff @(posedge clk) begin
    if (!rst_n) filtered_sat_event <= 1'b0;
    else filtered_sat_event <= filtered_sat;
  end

endmodule

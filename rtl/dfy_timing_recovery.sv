// Timing recovery: Mueller-Muller detector, PI loop filter and slew-limited PI code.
// The detector compares the front-end output with the final decisions, so no adaptive
// tap sits inside the loop. The slew limiter follows the phase of the loop filter one
// step per clock, unless a force or the master's coarse search owns the code target.
// In full-duplex tracking the loop filter itself applies the dead band, so the master's
// wrap hysteresis only acts in TRACK, the one mode in which the code can dither on the wrap.
module dfy_timing_recovery
  import dfy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              dsp_rst_n,
          dfy_sample_if.tr   sample,
          dfy_err_if.sink    err,
          dfy_timing_if.tr   timing,
          dfy_cfg_if.tr_unit cfg
);

  localparam int unsigned ERROR_W = X_W + 2;
  localparam logic signed [FREQ_W-1:0] ONE_WAY_HIGH = FREQ_W'(TR_ONE_WAY_FREQ);
  localparam logic signed [FREQ_W-1:0] ONE_WAY_LOW = -ONE_WAY_HIGH;

  logic                      unit_rst_n;
  logic                      master;
  logic                      forced;
  logic                      search_mode;
  logic                      tracking;
  logic                      phase_load;
  logic                      update_en;
  logic                      full_duplex;
  logic                      one_way_en;
  logic                      one_way_up;
  logic                      hysteresis_en;
  logic        [   PI_W-1:0] target_code;
  logic        [   PI_W-1:0] phase_code;
  logic        [   PI_W-1:0] search_code;
  logic        [   PI_W-1:0] code_next;
  logic        [   PI_W-1:0] pi_code;
  logic                      code_held;
  logic signed [ FREQ_W-1:0] freq;

  logic                      det_valid;
  logic signed [ERROR_W-1:0] det_error;
  logic                      loop_sat;
  logic                      filtered_sat;
  logic                      search_sat;

  assign unit_rst_n = rst_n && dsp_rst_n;

  // Mode decode
  assign master = timing.role_master;
  assign forced = cfg.tr.force_en;
  assign search_mode = master && (timing.mode == MODE_TRAIN) && !forced;
  assign tracking = !forced && !search_mode;
  assign phase_load = !tracking;
  assign update_en = tracking && !timing.freeze && (timing.mode != MODE_HOLD);
  assign full_duplex = tracking && (timing.mode == MODE_TRACK_FD);
  assign hysteresis_en = tracking && master && (timing.mode == MODE_TRACK) && !timing.freeze;

  // Slave's one-way rule above TR_ONE_WAY_FREQ
  assign one_way_up = !freq[FREQ_W-1];
  assign one_way_en = full_duplex && !master && ((freq >= ONE_WAY_HIGH) || (freq <= ONE_WAY_LOW));

  always_comb begin
    if (forced) target_code = cfg.tr.force_code;
    else if (search_mode) target_code = search_code;
    else target_code = phase_code;
  end

  dfy_tr_detector #(
      .ERROR_W(ERROR_W)
  ) u_detector (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .sample_valid  (sample.valid),
      .sample_data   (sample.data),
      .main_pos      (cfg.ffe.main_pos),
      .decision_valid(err.valid),
      .decision      (err.decision),
      .det_valid     (det_valid),
      .det_error     (det_error)
  );

  dfy_tr_loop_filter #(
      .ERROR_W(ERROR_W)
  ) u_loop_filter (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .det_valid         (det_valid),
      .det_error         (det_error),
      .update_en         (update_en),
      .full_duplex       (full_duplex),
      .role_master       (master),
      .freeze            (timing.freeze),
      .kp_shift          (timing.kp_shift),
      .ki_shift          (timing.ki_shift),
      .freq_limit        (cfg.tr.freq_limit),
      .dead_band         (cfg.tr.dead_band),
      .clear_int         (timing.clear_int),
      .cold_start        (timing.cold_start),
      .phase_load        (phase_load),
      .code_held         (code_held),
      .pi_code           (pi_code),
      .code_next         (code_next),
      .phase_code        (phase_code),
      .freq              (freq),
      .sat_event         (loop_sat),
      .filtered_sat_event(filtered_sat)
  );

  dfy_tr_search u_search (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .enable      (search_mode),
      .hold        (timing.freeze),
      .dwell       (cfg.tr.search_dwell),
      .sample_valid(sample.valid),
      .sample_data (sample.data),
      .pi_code     (pi_code),
      .target_code (search_code),
      .done        (timing.search_done),
      .sat_event   (search_sat)
  );

  dfy_tr_slew u_slew (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsp_rst_n    (dsp_rst_n),
      .role_master  (master),
      .target_code  (target_code),
      .linear_walk  (search_mode),
      .one_way_en   (one_way_en),
      .one_way_up   (one_way_up),
      .hysteresis_en(hysteresis_en),
      .hysteresis   (cfg.tr.hysteresis),
      .code_next    (code_next),
      .pi_code      (pi_code),
      .slip_fwd     (timing.slip_fwd),
      .slip_bwd     (timing.slip_bwd),
      .code_held    (code_held)
  );

  assign timing.pi_code   = pi_code;
  assign timing.freq      = freq;
  assign timing.sat_event = loop_sat || filtered_sat || search_sat;

endmodule

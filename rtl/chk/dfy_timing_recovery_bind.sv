// Checker binding for the timing recovery
bind dfy_timing_recovery dfy_timing_recovery_chk #(
    .ERROR_W(ERROR_W)
) u_timing_recovery_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dsp_rst_n   (dsp_rst_n),
    .sample_valid(sample.valid),
    .sample_data (sample.data),
    .err_valid   (err.valid),
    .main_pos    (cfg.ffe.main_pos),
    .role_master (timing.role_master),
    .pi_code     (timing.pi_code),
    .slip_fwd    (timing.slip_fwd),
    .slip_bwd    (timing.slip_bwd),
    .cursor      (u_detector.cursor),
    .det_valid   (det_valid),
    .det_error   (det_error),
    .step_en     (u_loop_filter.step_en),
    .kp_shift    (timing.kp_shift),
    .ki_shift    (timing.ki_shift),
    .prop        (u_loop_filter.prop_q),
    .inc         (u_loop_filter.inc_q),
    .freq        (timing.freq),
    .freq_limit  (cfg.tr.freq_limit),
    .freq_hold   (u_loop_filter.freq_hold),
    .freq_clear  (u_loop_filter.freq_clear),
    .accumulate  (u_search.accumulate),
    .square      (u_search.square_q),
    .energy      (u_search.energy),
    .force_en    (cfg.tr.force_en),
    .sat_event   (timing.sat_event)
);

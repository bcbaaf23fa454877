// Checker binding for the DFE and slicer
bind dfy_dfe_slicer dfy_dfe_slicer_chk #(
    .TAPS(TAPS)
) u_dfe_slicer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .eq_valid        (eq.valid),
    .eq_data         (eq.data),
    .bw_slicer       (sample.bw_slicer),
    .err_valid       (err_valid),
    .err_decision    (err_decision),
    .err_slicer_in   (err_slicer_in),
    .err_error       (err_error),
    .slicer_level    (cfg.dfe.slicer_level),
    .large_err_thresh(cfg.dfe.large_err_thresh),
    .large_err       (large_err_q),
    .taps            (taps),
    .acc             (u_adapt.acc_q),
    .update          (u_adapt.update),
    .leak_now        (u_adapt.leak_now),
    .leak_shift      (cfg.dfe.leak_shift),
    .inc             (u_adapt.inc_q),
    .regressor       (u_adapt.regressor_q),
    .restart         (loop.restart),
    .force_valid     (loop.force_valid),
    .force_index     (loop.force_index),
    .force_data      (loop.force_data),
    .sat_event       (loop.sat_event)
);

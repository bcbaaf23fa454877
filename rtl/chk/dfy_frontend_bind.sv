// Front-end checker bindings
bind dfy_frontend dfy_frontend_chk u_frontend_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_data        (adc_data),
    .slip_fwd        (timing.slip_fwd),
    .estimate        (echo.estimate),
    .residual        (echo.residual),
    .sample_valid    (sample.valid),
    .sample_data     (sample.data),
    .bw_slicer       (sample.bw_slicer),
    .slicer_level    (cfg.dfe.slicer_level),
    .err_valid       (err.valid),
    .err_error       (err.error),
    .adc_clip        (cfg.adc_clip),
    .offset          (offset),
    .train_correction(train_correction),
    .gain            (gain),
    .agc_force_en    (cfg.fe.agc_force_en),
    .agc_force_gain  (cfg.fe.agc_force_gain),
    .bw_mode         (bw_loop.mode),
    .bw_freeze       (bw_loop.freeze),
    .bw_restart      (bw_loop.restart),
    .bw_force        (bw_loop.force_valid),
    .ofs_mode        (ofs_loop.mode),
    .ofs_freeze      (ofs_loop.freeze),
    .ofs_restart     (ofs_loop.restart),
    .ofs_force       (ofs_loop.force_valid),
    .agc_mode        (agc_loop.mode),
    .agc_freeze      (agc_loop.freeze),
    .agc_restart     (agc_loop.restart),
    .agc_force       (agc_loop.force_valid)
);

bind dfy_fe_accum dfy_fe_accum_chk #(
    .ACC_W        (ACC_W),
    .ACC_SIGNED   (ACC_SIGNED),
    .STEP_W       (STEP_W),
    .STEP_SUBTRACT(STEP_SUBTRACT),
    .FORCE_SHIFT  (FORCE_SHIFT)
) u_accum_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .restart_value(restart_value),
    .force_valid  (force_valid),
    .force_data   (force_data),
    .update       (update),
    .step         (step),
    .acc          (acc_q),
    .sat_event    (sat_event)
);

bind dfy_fe_wander dfy_fe_wander_chk #(
    .STEP_W(STEP_W)
) u_wander_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mode        (loop.mode),
    .shift       (loop.shift),
    .tail_k1     (tail_k1),
    .residual    (residual),
    .train_update(train_update),
    .step        (train_step)
);

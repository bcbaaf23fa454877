// FFE checker binding
bind dfy_ffe dfy_ffe_chk #(
    .TAPS(TAPS)
) u_ffe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sample_valid (sample.valid),
    .sample_data  (sample.data),
    .eq_valid     (eq.valid),
    .eq_data      (eq.data),
    .err_valid    (err.valid),
    .aligned_valid(u_adapt.aligned_valid),
    .coef         (coef),
    .acc          (u_adapt.acc_q),
    .shadow       (u_adapt.shadow_q),
    .increment    (u_adapt.increment),
    .leak         (u_adapt.leak),
    .active       (u_adapt.active),
    .main_pos     (cfg.ffe.main_pos),
    .main_value   (cfg.ffe.main_value),
    .mode         (loop.mode),
    .freeze       (loop.freeze),
    .restart      (loop.restart),
    .force_valid  (loop.force_valid),
    .force_index  (loop.force_index),
    .force_data   (loop.force_data),
    .snap_req     (loop.snap_req),
    .read_index   (loop.read_index),
    .read_data    (loop.read_data),
    .sat_event    (loop.sat_event)
);

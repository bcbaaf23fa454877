// Progress checker binding for the slew limiter
bind dfy_tr_slew dfy_tr_slew_formal_chk u_tr_slew_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsp_rst_n    (dsp_rst_n),
    .target_code  (target_code),
    .linear_walk  (linear_walk),
    .one_way_en   (one_way_en),
    .one_way_up   (one_way_up),
    .hysteresis_en(hysteresis_en),
    .hysteresis   (hysteresis),
    .code_next    (code_next),
    .pi_code      (pi_code)
);

// Sequencer cover point binding
bind dfy_sequencer dfy_sequencer_cov u_sequencer_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctrl         (cfg.ctrl),
    .loss_thresh  (cfg.seq.loss_thresh),
    .level_min    (cfg.seq.level_min),
    .state        (state),
    .mse          (mse),
    .level        (level),
    .fail_event   (fail_event),
    .retrain_event(retrain_event),
    .cold_start   (cold_start),
    .modes        (modes),
    .loop_freeze  (loop_freeze),
    .gears        (gears),
    .err_valid    (err.valid),
    .err_decision (err.decision)
);

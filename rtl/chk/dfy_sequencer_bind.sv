// Sequencer checker binding
bind dfy_sequencer dfy_sequencer_chk u_sequencer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .rx_valid       (rx_valid),
    .link_ok        (link_ok),
    .err_valid      (err.valid),
    .occupancy      (occupancy),
    .buffer_full    (buffer_full),
    .mse            (mse),
    .mse_overflow   (mse_overflow),
    .level_overflow (level_overflow),
    .energy_overflow(energy_overflow),
    .fail_event     (fail_event),
    .retrain_event  (retrain_event),
    .link_loss_event(link_loss_event),
    .cold_start     (cold_start),
    .loop_restart   (loop_restart),
    .modes          (modes)
);

// Queue-model checker binding for the output buffer
bind dfy_seq_output dfy_seq_output_formal_chk u_seq_output_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .output_enable(output_enable),
    .in_valid     (in_valid),
    .in_symbol    (in_symbol),
    .slip_bwd     (slip_bwd),
    .main_pos     (main_pos),
    .full         (full),
    .occupancy    (occupancy),
    .rx_symbol    (rx_symbol),
    .rx_valid     (rx_valid)
);

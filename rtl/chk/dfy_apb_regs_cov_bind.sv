// Register bank cover point binding
bind dfy_apb_regs dfy_apb_regs_cov u_apb_regs_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .irq_events(irq_events)
);

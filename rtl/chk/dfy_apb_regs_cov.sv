// Cover points of the register bank: every interrupt cause
module dfy_apb_regs_cov
  import dfy_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [IRQ_W-1:0] irq_events
);

  c_irq_link_up :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_LINK_UP]);

  c_irq_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_LINK_DOWN]);

  c_irq_snap_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_SNAP_DONE]);

  c_irq_cnt_sat :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_CNT_SAT]);

  c_irq_train_fail :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_TRAIN_FAIL]);

  c_irq_slip :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_SLIP]);

endmodule

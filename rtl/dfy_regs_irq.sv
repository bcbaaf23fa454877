// Interrupt status and enable, and the sticky training-failure register
module dfy_regs_irq
  import dfy_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REG_WORD_W-1:0] word,
    input  logic                  write_strobe,
    input  logic [     IRQ_W-1:0] wdata,
    input  logic [     IRQ_W-1:0] events,
    input  logic [    FAIL_W-1:0] fail_events,
    output logic                  hit,
    output logic [APB_DATA_W-1:0] rdata,
    output logic                  irq
);

  if (FAIL_W > IRQ_W) begin : g_width_check
    $error("TRAIN_FAIL is wider than the write data kept here");
  end

  logic [ IRQ_W-1:0] status;
  logic [ IRQ_W-1:0] enable;
  logic [FAIL_W-1:0] fail;
  logic [ IRQ_W-1:0] status_clear;
  logic [FAIL_W-1:0] fail_clear;

  assign status_clear = (write_strobe && word == reg_word(REG_IRQ_STATUS)) ? wdata : '0;
  assign fail_clear   = (write_strobe && word == reg_word(REG_TRAIN_FAIL)) ? wdata[FAIL_W-1:0] : '0;

  // Write one to clear. An event in the clearing cycle keeps its bit set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      fail   <= '0;
    end else begin
      status <= (status & ~status_clear) | events;
      fail   <= (fail & ~fail_clear) | fail_events;
      if (write_strobe && word == reg_word(REG_IRQ_ENABLE)) begin
        enable <= wdata;
      end
    end
  end

  assign irq = |(status & enable);

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    case (word)
      reg_word(REG_IRQ_STATUS): rdata[IRQ_W-1:0] = status;
      reg_word(REG_IRQ_ENABLE): rdata[IRQ_W-1:0] = enable;
      reg_word(REG_TRAIN_FAIL): rdata[FAIL_W-1:0] = fail;
      default: hit = 1'b0;
    endcase
  end

endmodule

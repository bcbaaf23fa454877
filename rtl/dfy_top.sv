// Dobsonfly-EQ receive DSP, top level
module dfy_top
  import dfy_pkg::*;
#(
    parameter int unsigned EC_TAP_COUNT  = EC_TAPS,
    parameter int unsigned FFE_TAP_COUNT = FFE_TAPS,
    parameter int unsigned DFE_TAP_COUNT = DFE_TAPS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  role_master,
    input  logic [     ADC_W-1:0] adc_data,
    output logic [      PI_W-1:0] pi_code,
    input  sym_t                  tx_symbol,
    output sym_t                  rx_symbol,
    output logic                  rx_valid,
    output logic                  link_ok,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  logic dsp_rst_n;

  dfy_sample_if sample_bus ();
  dfy_eq_if eq_bus ();
  dfy_echo_if echo_bus ();
  dfy_err_if err_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();
  dfy_loop_if ec_loop ();
  dfy_loop_if ffe_loop ();
  dfy_loop_if dfe_loop ();
  dfy_loop_if agc_loop ();
  dfy_loop_if bw_loop ();
  dfy_loop_if ofs_loop ();

  assign pi_code = timing_bus.pi_code;

  dfy_frontend u_frontend (
      .clk     (clk),
      .rst_n   (dsp_rst_n),
      .adc_data(adc_data),
      .echo    (echo_bus.fe),
      .sample  (sample_bus.fe),
      .err     (err_bus.sink),
      .agc_loop(agc_loop.unit),
      .bw_loop (bw_loop.unit),
      .ofs_loop(ofs_loop.unit),
      .timing  (timing_bus.fe),
      .cfg     (cfg_bus.fe_unit)
  );

  dfy_echo_canceller #(
      .TAPS(EC_TAP_COUNT)
  ) u_echo_canceller (
      .clk      (clk),
      .rst_n    (dsp_rst_n),
      .tx_symbol(tx_symbol),
      .echo     (echo_bus.ec),
      .err      (err_bus.sink),
      .loop     (ec_loop.unit),
      .timing   (timing_bus.ec),
      .cfg      (cfg_bus.ec_unit)
  );

  dfy_ffe #(
      .TAPS(FFE_TAP_COUNT)
  ) u_ffe (
      .clk   (clk),
      .rst_n (dsp_rst_n),
      .sample(sample_bus.ffe),
      .eq    (eq_bus.src),
      .err   (err_bus.sink),
      .loop  (ffe_loop.unit),
      .cfg   (cfg_bus.ffe_unit)
  );

  dfy_dfe_slicer #(
      .TAPS(DFE_TAP_COUNT)
  ) u_dfe_slicer (
      .clk   (clk),
      .rst_n (dsp_rst_n),
      .eq    (eq_bus.dst),
      .sample(sample_bus.dfe),
      .err   (err_bus.src),
      .loop  (dfe_loop.unit),
      .cfg   (cfg_bus.dfe_unit)
  );

  dfy_timing_recovery u_timing_recovery (
      .clk   (clk),
      .rst_n (rst_n),
      .dsp_rst_n(dsp_rst_n),
      .sample(sample_bus.tr),
      .err   (err_bus.sink),
      .timing(timing_bus.tr),
      .cfg   (cfg_bus.tr_unit)
  );

  dfy_sequencer u_sequencer (
      .clk        (clk),
      .rst_n      (dsp_rst_n),
      .role_master(role_master),
      .tx_symbol  (tx_symbol),
      .err        (err_bus.sink),
      .echo       (echo_bus.mon),
      .sample     (sample_bus.mon),
      .ec_loop    (ec_loop.seq),
      .ffe_loop   (ffe_loop.seq),
      .dfe_loop   (dfe_loop.seq),
      .agc_loop   (agc_loop.seq),
      .bw_loop    (bw_loop.seq),
      .ofs_loop   (ofs_loop.seq),
      .timing     (timing_bus.seq),
      .cfg        (cfg_bus.seq_unit),
      .rx_symbol  (rx_symbol),
      .rx_valid   (rx_valid),
      .link_ok    (link_ok)
  );

  dfy_apb_regs #(
      .EC_TAP_COUNT (EC_TAP_COUNT),
      .FFE_TAP_COUNT(FFE_TAP_COUNT),
      .DFE_TAP_COUNT(DFE_TAP_COUNT)
  ) u_apb_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .dsp_rst_n(dsp_rst_n),
      .ec_loop  (ec_loop.regs),
      .ffe_loop (ffe_loop.regs),
      .dfe_loop (dfe_loop.regs),
      .agc_loop (agc_loop.regs),
      .bw_loop  (bw_loop.regs),
      .ofs_loop (ofs_loop.regs),
      .timing   (timing_bus.regs),
      .cfg      (cfg_bus.regs)
  );

endmodule

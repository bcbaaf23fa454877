// APB register bank with flat ports, for unit layout
module dfy_pnr_apb_regs
  import dfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    output logic dsp_rst_n,
    output logic ec_loop_freeze,
    output logic ec_loop_force_valid,
    output logic [COEF_IDX_W-1:0] ec_loop_force_index,
    output logic [WORD_W-1:0] ec_loop_force_data,
    output logic ec_loop_snap_req,
    output logic [COEF_IDX_W-1:0] ec_loop_read_index,
    input logic [WORD_W-1:0] ec_loop_read_data,
    input logic ec_loop_sat_event,
    output logic ffe_loop_freeze,
    output logic ffe_loop_force_valid,
    output logic [COEF_IDX_W-1:0] ffe_loop_force_index,
    output logic [WORD_W-1:0] ffe_loop_force_data,
    output logic ffe_loop_snap_req,
    output logic [COEF_IDX_W-1:0] ffe_loop_read_index,
    input logic [WORD_W-1:0] ffe_loop_read_data,
    input logic ffe_loop_sat_event,
    output logic dfe_loop_freeze,
    output logic dfe_loop_force_valid,
    output logic [COEF_IDX_W-1:0] dfe_loop_force_index,
    output logic [WORD_W-1:0] dfe_loop_force_data,
    output logic dfe_loop_snap_req,
    output logic [COEF_IDX_W-1:0] dfe_loop_read_index,
    input logic [WORD_W-1:0] dfe_loop_read_data,
    input logic dfe_loop_sat_event,
    output logic agc_loop_freeze,
    output logic agc_loop_force_valid,
    output logic [COEF_IDX_W-1:0] agc_loop_force_index,
    output logic [WORD_W-1:0] agc_loop_force_data,
    output logic agc_loop_snap_req,
    output logic [COEF_IDX_W-1:0] agc_loop_read_index,
    input logic [WORD_W-1:0] agc_loop_read_data,
    input logic agc_loop_sat_event,
    output logic bw_loop_freeze,
    output logic bw_loop_force_valid,
    output logic [COEF_IDX_W-1:0] bw_loop_force_index,
    output logic [WORD_W-1:0] bw_loop_force_data,
    output logic bw_loop_snap_req,
    output logic [COEF_IDX_W-1:0] bw_loop_read_index,
    input logic [WORD_W-1:0] bw_loop_read_data,
    input logic bw_loop_sat_event,
    output logic ofs_loop_freeze,
    output logic ofs_loop_force_valid,
    output logic [COEF_IDX_W-1:0] ofs_loop_force_index,
    output logic [WORD_W-1:0] ofs_loop_force_data,
    output logic ofs_loop_snap_req,
    output logic [COEF_IDX_W-1:0] ofs_loop_read_index,
    input logic [WORD_W-1:0] ofs_loop_read_data,
    input logic ofs_loop_sat_event,
    output logic timing_freeze,
    input logic [PI_W-1:0] timing_pi_code,
    input logic signed [FREQ_W-1:0] timing_freq,
    input logic timing_slip_fwd,
    input logic timing_slip_bwd,
    input logic timing_sat_event,
    input logic timing_role_master,
    output ctrl_t cfg_ctrl,
    output manual_cfg_t cfg_manual,
    output ec_cfg_t cfg_ec,
    output ffe_cfg_t cfg_ffe,
    output dfe_cfg_t cfg_dfe,
    output fe_cfg_t cfg_fe,
    output tr_cfg_t cfg_tr,
    output seq_cfg_t cfg_seq,
    input seq_status_t cfg_status,
    input logic cfg_adc_clip,
    input logic cfg_tx_illegal,
    input logic cfg_large_err
);

  dfy_loop_if ec_loop_bus ();
  dfy_loop_if ffe_loop_bus ();
  dfy_loop_if dfe_loop_bus ();
  dfy_loop_if agc_loop_bus ();
  dfy_loop_if bw_loop_bus ();
  dfy_loop_if ofs_loop_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  assign ec_loop_freeze = ec_loop_bus.freeze;
  assign ec_loop_force_valid = ec_loop_bus.force_valid;
  assign ec_loop_force_index = ec_loop_bus.force_index;
  assign ec_loop_force_data = ec_loop_bus.force_data;
  assign ec_loop_snap_req = ec_loop_bus.snap_req;
  assign ec_loop_read_index = ec_loop_bus.read_index;
  assign ec_loop_bus.read_data = ec_loop_read_data;
  assign ec_loop_bus.sat_event = ec_loop_sat_event;
  assign ffe_loop_freeze = ffe_loop_bus.freeze;
  assign ffe_loop_force_valid = ffe_loop_bus.force_valid;
  assign ffe_loop_force_index = ffe_loop_bus.force_index;
  assign ffe_loop_force_data = ffe_loop_bus.force_data;
  assign ffe_loop_snap_req = ffe_loop_bus.snap_req;
  assign ffe_loop_read_index = ffe_loop_bus.read_index;
  assign ffe_loop_bus.read_data = ffe_loop_read_data;
  assign ffe_loop_bus.sat_event = ffe_loop_sat_event;
  assign dfe_loop_freeze = dfe_loop_bus.freeze;
  assign dfe_loop_force_valid = dfe_loop_bus.force_valid;
  assign dfe_loop_force_index = dfe_loop_bus.force_index;
  assign dfe_loop_force_data = dfe_loop_bus.force_data;
  assign dfe_loop_snap_req = dfe_loop_bus.snap_req;
  assign dfe_loop_read_index = dfe_loop_bus.read_index;
  assign dfe_loop_bus.read_data = dfe_loop_read_data;
  assign dfe_loop_bus.sat_event = dfe_loop_sat_event;
  assign agc_loop_freeze = agc_loop_bus.freeze;
  assign agc_loop_force_valid = agc_loop_bus.force_valid;
  assign agc_loop_force_index = agc_loop_bus.force_index;
  assign agc_loop_force_data = agc_loop_bus.force_data;
  assign agc_loop_snap_req = agc_loop_bus.snap_req;
  assign agc_loop_read_index = agc_loop_bus.read_index;
  assign agc_loop_bus.read_data = agc_loop_read_data;
  assign agc_loop_bus.sat_event = agc_loop_sat_event;
  assign bw_loop_freeze = bw_loop_bus.freeze;
  assign bw_loop_force_valid = bw_loop_bus.force_valid;
  assign bw_loop_force_index = bw_loop_bus.force_index;
  assign bw_loop_force_data = bw_loop_bus.force_data;
  assign bw_loop_snap_req = bw_loop_bus.snap_req;
  assign bw_loop_read_index = bw_loop_bus.read_index;
  assign bw_loop_bus.read_data = bw_loop_read_data;
  assign bw_loop_bus.sat_event = bw_loop_sat_event;
  assign ofs_loop_freeze = ofs_loop_bus.freeze;
  assign ofs_loop_force_valid = ofs_loop_bus.force_valid;
  assign ofs_loop_force_index = ofs_loop_bus.force_index;
  assign ofs_loop_force_data = ofs_loop_bus.force_data;
  assign ofs_loop_snap_req = ofs_loop_bus.snap_req;
  assign ofs_loop_read_index = ofs_loop_bus.read_index;
  assign ofs_loop_bus.read_data = ofs_loop_read_data;
  assign ofs_loop_bus.sat_event = ofs_loop_sat_event;
  assign timing_freeze = timing_bus.freeze;
  assign timing_bus.pi_code = timing_pi_code;
  assign timing_bus.freq = timing_freq;
  assign timing_bus.slip_fwd = timing_slip_fwd;
  assign timing_bus.slip_bwd = timing_slip_bwd;
  assign timing_bus.sat_event = timing_sat_event;
  assign timing_bus.role_master = timing_role_master;
  assign cfg_ctrl = cfg_bus.ctrl;
  assign cfg_manual = cfg_bus.manual;
  assign cfg_ec = cfg_bus.ec;
  assign cfg_ffe = cfg_bus.ffe;
  assign cfg_dfe = cfg_bus.dfe;
  assign cfg_fe = cfg_bus.fe;
  assign cfg_tr = cfg_bus.tr;
  assign cfg_seq = cfg_bus.seq;
  assign cfg_bus.status = cfg_status;
  assign cfg_bus.adc_clip = cfg_adc_clip;
  assign cfg_bus.tx_illegal = cfg_tx_illegal;
  assign cfg_bus.large_err = cfg_large_err;

  dfy_apb_regs #(
      .EC_TAP_COUNT(EC_TAPS),
      .FFE_TAP_COUNT(FFE_TAPS),
      .DFE_TAP_COUNT(DFE_TAPS)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .dsp_rst_n(dsp_rst_n),
      .ec_loop(ec_loop_bus.regs),
      .ffe_loop(ffe_loop_bus.regs),
      .dfe_loop(dfe_loop_bus.regs),
      .agc_loop(agc_loop_bus.regs),
      .bw_loop(bw_loop_bus.regs),
      .ofs_loop(ofs_loop_bus.regs),
      .timing(timing_bus.regs),
      .cfg(cfg_bus.regs)
  );

endmodule

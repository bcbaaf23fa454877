// Start-up sequencer with flat ports, for unit layout
module dfy_pnr_sequencer
  import dfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic role_master,
    input sym_t tx_symbol,
    input logic err_valid,
    input sym_t err_decision,
    input logic signed [Z_W-1:0] err_slicer_in,
    input logic signed [ERR_W-1:0] err_error,
    input logic signed [SAMPLE_W-1:0] echo_estimate,
    input logic signed [SAMPLE_W-1:0] echo_residual,
    input logic sample_valid,
    input logic signed [X_W-1:0] sample_data,
    input logic signed [Z_W-1:0] sample_bw_slicer,
    output loop_mode_e ec_loop_mode,
    output logic [SHIFT_W-1:0] ec_loop_shift,
    output logic ec_loop_restart,
    input logic ec_loop_freeze,
    output loop_mode_e ffe_loop_mode,
    output logic [SHIFT_W-1:0] ffe_loop_shift,
    output logic ffe_loop_restart,
    input logic ffe_loop_freeze,
    output loop_mode_e dfe_loop_mode,
    output logic [SHIFT_W-1:0] dfe_loop_shift,
    output logic dfe_loop_restart,
    input logic dfe_loop_freeze,
    output loop_mode_e agc_loop_mode,
    output logic [SHIFT_W-1:0] agc_loop_shift,
    output logic agc_loop_restart,
    input logic agc_loop_freeze,
    output loop_mode_e bw_loop_mode,
    output logic [SHIFT_W-1:0] bw_loop_shift,
    output logic bw_loop_restart,
    input logic bw_loop_freeze,
    output loop_mode_e ofs_loop_mode,
    output logic [SHIFT_W-1:0] ofs_loop_shift,
    output logic ofs_loop_restart,
    input logic ofs_loop_freeze,
    output loop_mode_e timing_mode,
    output logic [SHIFT_W-1:0] timing_kp_shift,
    output logic [SHIFT_W-1:0] timing_ki_shift,
    output logic timing_clear_int,
    output logic timing_cold_start,
    output logic timing_role_master,
    input logic timing_search_done,
    input logic timing_slip_fwd,
    input logic timing_slip_bwd,
    input ctrl_t cfg_ctrl,
    input manual_cfg_t cfg_manual,
    input seq_cfg_t cfg_seq,
    input ffe_cfg_t cfg_ffe,
    output seq_status_t cfg_status,
    output logic cfg_tx_active,
    output sym_t rx_symbol,
    output logic rx_valid,
    output logic link_ok
);

  dfy_err_if err_bus ();
  dfy_echo_if echo_bus ();
  dfy_sample_if sample_bus ();
  dfy_loop_if ec_loop_bus ();
  dfy_loop_if ffe_loop_bus ();
  dfy_loop_if dfe_loop_bus ();
  dfy_loop_if agc_loop_bus ();
  dfy_loop_if bw_loop_bus ();
  dfy_loop_if ofs_loop_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  assign err_bus.valid = err_valid;
  assign err_bus.decision = err_decision;
  assign err_bus.slicer_in = err_slicer_in;
  assign err_bus.error = err_error;
  assign echo_bus.estimate = echo_estimate;
  assign echo_bus.residual = echo_residual;
  assign sample_bus.valid = sample_valid;
  assign sample_bus.data = sample_data;
  assign sample_bus.bw_slicer = sample_bw_slicer;
  assign ec_loop_mode = ec_loop_bus.mode;
  assign ec_loop_shift = ec_loop_bus.shift;
  assign ec_loop_restart = ec_loop_bus.restart;
  assign ec_loop_bus.freeze = ec_loop_freeze;
  assign ffe_loop_mode = ffe_loop_bus.mode;
  assign ffe_loop_shift = ffe_loop_bus.shift;
  assign ffe_loop_restart = ffe_loop_bus.restart;
  assign ffe_loop_bus.freeze = ffe_loop_freeze;
  assign dfe_loop_mode = dfe_loop_bus.mode;
  assign dfe_loop_shift = dfe_loop_bus.shift;
  assign dfe_loop_restart = dfe_loop_bus.restart;
  assign dfe_loop_bus.freeze = dfe_loop_freeze;
  assign agc_loop_mode = agc_loop_bus.mode;
  assign agc_loop_shift = agc_loop_bus.shift;
  assign agc_loop_restart = agc_loop_bus.restart;
  assign agc_loop_bus.freeze = agc_loop_freeze;
  assign bw_loop_mode = bw_loop_bus.mode;
  assign bw_loop_shift = bw_loop_bus.shift;
  assign bw_loop_restart = bw_loop_bus.restart;
  assign bw_loop_bus.freeze = bw_loop_freeze;
  assign ofs_loop_mode = ofs_loop_bus.mode;
  assign ofs_loop_shift = ofs_loop_bus.shift;
  assign ofs_loop_restart = ofs_loop_bus.restart;
  assign ofs_loop_bus.freeze = ofs_loop_freeze;
  assign timing_mode = timing_bus.mode;
  assign timing_kp_shift = timing_bus.kp_shift;
  assign timing_ki_shift = timing_bus.ki_shift;
  assign timing_clear_int = timing_bus.clear_int;
  assign timing_cold_start = timing_bus.cold_start;
  assign timing_role_master = timing_bus.role_master;
  assign timing_bus.search_done = timing_search_done;
  assign timing_bus.slip_fwd = timing_slip_fwd;
  assign timing_bus.slip_bwd = timing_slip_bwd;
  assign cfg_bus.ctrl = cfg_ctrl;
  assign cfg_bus.manual = cfg_manual;
  assign cfg_bus.seq = cfg_seq;
  assign cfg_bus.ffe = cfg_ffe;
  assign cfg_status = cfg_bus.status;
  assign cfg_tx_active = cfg_bus.tx_active;

  dfy_sequencer u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .role_master(role_master),
      .tx_symbol(tx_symbol),
      .err(err_bus.sink),
      .echo(echo_bus.mon),
      .sample(sample_bus.mon),
      .ec_loop(ec_loop_bus.seq),
      .ffe_loop(ffe_loop_bus.seq),
      .dfe_loop(dfe_loop_bus.seq),
      .agc_loop(agc_loop_bus.seq),
      .bw_loop(bw_loop_bus.seq),
      .ofs_loop(ofs_loop_bus.seq),
      .timing(timing_bus.seq),
      .cfg(cfg_bus.seq_unit),
      .rx_symbol(rx_symbol),
      .rx_valid(rx_valid),
      .link_ok(link_ok)
  );

endmodule

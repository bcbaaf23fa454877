// Front end with flat ports, for unit layout
module dfy_pnr_frontend
  import dfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [ADC_W-1:0] adc_data,
    input logic signed [SAMPLE_W-1:0] echo_estimate,
    output logic signed [SAMPLE_W-1:0] echo_residual,
    output logic sample_valid,
    output logic signed [X_W-1:0] sample_data,
    output logic signed [Z_W-1:0] sample_bw_slicer,
    input logic err_valid,
    input sym_t err_decision,
    input logic signed [Z_W-1:0] err_slicer_in,
    input logic signed [ERR_W-1:0] err_error,
    input loop_mode_e agc_loop_mode,
    input logic [SHIFT_W-1:0] agc_loop_shift,
    input logic agc_loop_restart,
    input logic agc_loop_freeze,
    input logic agc_loop_force_valid,
    input logic [COEF_IDX_W-1:0] agc_loop_force_index,
    input logic [WORD_W-1:0] agc_loop_force_data,
    input logic agc_loop_snap_req,
    input logic [COEF_IDX_W-1:0] agc_loop_read_index,
    output logic [WORD_W-1:0] agc_loop_read_data,
    output logic agc_loop_sat_event,
    input loop_mode_e bw_loop_mode,
    input logic [SHIFT_W-1:0] bw_loop_shift,
    input logic bw_loop_restart,
    input logic bw_loop_freeze,
    input logic bw_loop_force_valid,
    input logic [COEF_IDX_W-1:0] bw_loop_force_index,
    input logic [WORD_W-1:0] bw_loop_force_data,
    input logic bw_loop_snap_req,
    input logic [COEF_IDX_W-1:0] bw_loop_read_index,
    output logic [WORD_W-1:0] bw_loop_read_data,
    output logic bw_loop_sat_event,
    input loop_mode_e ofs_loop_mode,
    input logic [SHIFT_W-1:0] ofs_loop_shift,
    input logic ofs_loop_restart,
    input logic ofs_loop_freeze,
    input logic ofs_loop_force_valid,
    input logic [COEF_IDX_W-1:0] ofs_loop_force_index,
    input logic [WORD_W-1:0] ofs_loop_force_data,
    input logic ofs_loop_snap_req,
    input logic [COEF_IDX_W-1:0] ofs_loop_read_index,
    output logic [WORD_W-1:0] ofs_loop_read_data,
    output logic ofs_loop_sat_event,
    input logic timing_role_master,
    input logic timing_slip_fwd,
    input logic timing_slip_bwd,
    input fe_cfg_t cfg_fe,
    input dfe_cfg_t cfg_dfe,
    input ec_cfg_t cfg_ec,
    output logic cfg_adc_clip
);

  dfy_echo_if echo_bus ();
  dfy_sample_if sample_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if agc_loop_bus ();
  dfy_loop_if bw_loop_bus ();
  dfy_loop_if ofs_loop_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  assign echo_bus.estimate = echo_estimate;
  assign echo_residual = echo_bus.residual;
  assign sample_valid = sample_bus.valid;
  assign sample_data = sample_bus.data;
  assign sample_bw_slicer = sample_bus.bw_slicer;
  assign err_bus.valid = err_valid;
  assign err_bus.decision = err_decision;
  assign err_bus.slicer_in = err_slicer_in;
  assign err_bus.error = err_error;
  assign agc_loop_bus.mode = agc_loop_mode;
  assign agc_loop_bus.shift = agc_loop_shift;
  assign agc_loop_bus.restart = agc_loop_restart;
  assign agc_loop_bus.freeze = agc_loop_freeze;
  assign agc_loop_bus.force_valid = agc_loop_force_valid;
  assign agc_loop_bus.force_index = agc_loop_force_index;
  assign agc_loop_bus.force_data = agc_loop_force_data;
  assign agc_loop_bus.snap_req = agc_loop_snap_req;
  assign agc_loop_bus.read_index = agc_loop_read_index;
  assign agc_loop_read_data = agc_loop_bus.read_data;
  assign agc_loop_sat_event = agc_loop_bus.sat_event;
  assign bw_loop_bus.mode = bw_loop_mode;
  assign bw_loop_bus.shift = bw_loop_shift;
  assign bw_loop_bus.restart = bw_loop_restart;
  assign bw_loop_bus.freeze = bw_loop_freeze;
  assign bw_loop_bus.force_valid = bw_loop_force_valid;
  assign bw_loop_bus.force_index = bw_loop_force_index;
  assign bw_loop_bus.force_data = bw_loop_force_data;
  assign bw_loop_bus.snap_req = bw_loop_snap_req;
  assign bw_loop_bus.read_index = bw_loop_read_index;
  assign bw_loop_read_data = bw_loop_bus.read_data;
  assign bw_loop_sat_event = bw_loop_bus.sat_event;
  assign ofs_loop_bus.mode = ofs_loop_mode;
  assign ofs_loop_bus.shift = ofs_loop_shift;
  assign ofs_loop_bus.restart = ofs_loop_restart;
  assign ofs_loop_bus.freeze = ofs_loop_freeze;
  assign ofs_loop_bus.force_valid = ofs_loop_force_valid;
  assign ofs_loop_bus.force_index = ofs_loop_force_index;
  assign ofs_loop_bus.force_data = ofs_loop_force_data;
  assign ofs_loop_bus.snap_req = ofs_loop_snap_req;
  assign ofs_loop_bus.read_index = ofs_loop_read_index;
  assign ofs_loop_read_data = ofs_loop_bus.read_data;
  assign ofs_loop_sat_event = ofs_loop_bus.sat_event;
  assign timing_bus.role_master = timing_role_master;
  assign timing_bus.slip_fwd = timing_slip_fwd;
  assign timing_bus.slip_bwd = timing_slip_bwd;
  assign cfg_bus.fe = cfg_fe;
  assign cfg_bus.dfe = cfg_dfe;
  assign cfg_bus.ec = cfg_ec;
  assign cfg_adc_clip = cfg_bus.adc_clip;

  dfy_frontend u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .echo(echo_bus.fe),
      .sample(sample_bus.fe),
      .err(err_bus.sink),
      .agc_loop(agc_loop_bus.unit),
      .bw_loop(bw_loop_bus.unit),
      .ofs_loop(ofs_loop_bus.unit),
      .timing(timing_bus.fe),
      .cfg(cfg_bus.fe_unit)
  );

endmodule

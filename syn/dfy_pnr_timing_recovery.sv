// Timing recovery with flat ports, for unit layout
module dfy_pnr_timing_recovery
  import dfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dsp_rst_n,
    input logic sample_valid,
    input logic signed [X_W-1:0] sample_data,
    input logic err_valid,
    input sym_t err_decision,
    input logic signed [Z_W-1:0] err_slicer_in,
    input logic signed [ERR_W-1:0] err_error,
    input loop_mode_e timing_mode,
    input logic [SHIFT_W-1:0] timing_kp_shift,
    input logic [SHIFT_W-1:0] timing_ki_shift,
    input logic timing_clear_int,
    input logic timing_cold_start,
    input logic timing_role_master,
    input logic timing_freeze,
    output logic [PI_W-1:0] timing_pi_code,
    output logic signed [FREQ_W-1:0] timing_freq,
    output logic timing_search_done,
    output logic timing_slip_fwd,
    output logic timing_slip_bwd,
    output logic timing_sat_event,
    input tr_cfg_t cfg_tr,
    input ffe_cfg_t cfg_ffe
);

  dfy_sample_if sample_bus ();
  dfy_err_if err_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  assign sample_bus.valid = sample_valid;
  assign sample_bus.data = sample_data;
  assign err_bus.valid = err_valid;
  assign err_bus.decision = err_decision;
  assign err_bus.slicer_in = err_slicer_in;
  assign err_bus.error = err_error;
  assign timing_bus.mode = timing_mode;
  assign timing_bus.kp_shift = timing_kp_shift;
  assign timing_bus.ki_shift = timing_ki_shift;
  assign timing_bus.clear_int = timing_clear_int;
  assign timing_bus.cold_start = timing_cold_start;
  assign timing_bus.role_master = timing_role_master;
  assign timing_bus.freeze = timing_freeze;
  assign timing_pi_code = timing_bus.pi_code;
  assign timing_freq = timing_bus.freq;
  assign timing_search_done = timing_bus.search_done;
  assign timing_slip_fwd = timing_bus.slip_fwd;
  assign timing_slip_bwd = timing_bus.slip_bwd;
  assign timing_sat_event = timing_bus.sat_event;
  assign cfg_bus.tr = cfg_tr;
  assign cfg_bus.ffe = cfg_ffe;

  dfy_timing_recovery u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .dsp_rst_n(dsp_rst_n),
      .sample(sample_bus.tr),
      .err(err_bus.sink),
      .timing(timing_bus.tr),
      .cfg(cfg_bus.tr_unit)
  );

endmodule

// Echo canceller with flat ports, for unit layout
module dfy_pnr_echo_canceller
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input logic clk,
    input logic rst_n,
    input sym_t tx_symbol,
    output logic signed [SAMPLE_W-1:0] echo_estimate,
    input logic signed [SAMPLE_W-1:0] echo_residual,
    input logic err_valid,
    input sym_t err_decision,
    input logic signed [Z_W-1:0] err_slicer_in,
    input logic signed [ERR_W-1:0] err_error,
    input loop_mode_e loop_mode,
    input logic [SHIFT_W-1:0] loop_shift,
    input logic loop_restart,
    input logic loop_freeze,
    input logic loop_force_valid,
    input logic [COEF_IDX_W-1:0] loop_force_index,
    input logic [WORD_W-1:0] loop_force_data,
    input logic loop_snap_req,
    input logic [COEF_IDX_W-1:0] loop_read_index,
    output logic [WORD_W-1:0] loop_read_data,
    output logic loop_sat_event,
    input logic timing_role_master,
    input logic timing_slip_fwd,
    input logic timing_slip_bwd,
    input ec_cfg_t cfg_ec,
    input ffe_cfg_t cfg_ffe,
    input logic cfg_tx_active,
    output logic cfg_tx_illegal
);

  dfy_echo_if echo_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  dfy_timing_if timing_bus ();
  dfy_cfg_if cfg_bus ();

  assign echo_estimate = echo_bus.estimate;
  assign echo_bus.residual = echo_residual;
  assign err_bus.valid = err_valid;
  assign err_bus.decision = err_decision;
  assign err_bus.slicer_in = err_slicer_in;
  assign err_bus.error = err_error;
  assign loop_bus.mode = loop_mode;
  assign loop_bus.shift = loop_shift;
  assign loop_bus.restart = loop_restart;
  assign loop_bus.freeze = loop_freeze;
  assign loop_bus.force_valid = loop_force_valid;
  assign loop_bus.force_index = loop_force_index;
  assign loop_bus.force_data = loop_force_data;
  assign loop_bus.snap_req = loop_snap_req;
  assign loop_bus.read_index = loop_read_index;
  assign loop_read_data = loop_bus.read_data;
  assign loop_sat_event = loop_bus.sat_event;
  assign timing_bus.role_master = timing_role_master;
  assign timing_bus.slip_fwd = timing_slip_fwd;
  assign timing_bus.slip_bwd = timing_slip_bwd;
  assign cfg_bus.ec = cfg_ec;
  assign cfg_bus.ffe = cfg_ffe;
  assign cfg_bus.tx_active = cfg_tx_active;
  assign cfg_tx_illegal = cfg_bus.tx_illegal;

  dfy_echo_canceller #(
      .TAPS(TAPS)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .tx_symbol(tx_symbol),
      .echo(echo_bus.ec),
      .err(err_bus.sink),
      .loop(loop_bus.unit),
      .timing(timing_bus.ec),
      .cfg(cfg_bus.ec_unit)
  );

endmodule

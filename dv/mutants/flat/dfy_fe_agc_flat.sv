// AGC loop with flat ports for the equivalence proof
module dfy_fe_agc_flat
  import dfy_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic signed [       X_W-1:0] sample,
    input  logic                         sample_valid,
    input  logic                         err_valid,
    input  sym_t                         err_decision,
    input  logic signed [       Z_W-1:0] err_slicer_in,
    input  logic signed [     ERR_W-1:0] err_error,
    input  loop_mode_e                   loop_mode,
    input  logic        [   SHIFT_W-1:0] loop_shift,
    input  logic                         loop_restart,
    input  logic                         loop_freeze,
    input  logic                         loop_force_valid,
    input  logic        [COEF_IDX_W-1:0] loop_force_index,
    input  logic        [    WORD_W-1:0] loop_force_data,
    input  logic                         loop_snap_req,
    input  logic        [COEF_IDX_W-1:0] loop_read_index,
    output logic        [    WORD_W-1:0] loop_read_data,
    output logic                         loop_sat_event,
    input  fe_cfg_t                      fe_cfg,
    output logic        [AGC_GAIN_W-1:0] gain
);

  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();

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

  dfy_fe_agc u_agc (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample      (sample),
      .sample_valid(sample_valid),
      .err         (err_bus.sink),
      .loop        (loop_bus.unit),
      .fe_cfg      (fe_cfg),
      .gain        (gain)
  );

endmodule

// FFE with flat ports, for unit layout
module dfy_pnr_ffe
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = FFE_TAPS
) (
    input logic clk,
    input logic rst_n,
    input logic sample_valid,
    input logic signed [X_W-1:0] sample_data,
    output logic eq_valid,
    output logic signed [Z_W-1:0] eq_data,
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
    input ffe_cfg_t cfg_ffe
);

  dfy_sample_if sample_bus ();
  dfy_eq_if eq_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  dfy_cfg_if cfg_bus ();

  assign sample_bus.valid = sample_valid;
  assign sample_bus.data = sample_data;
  assign eq_valid = eq_bus.valid;
  assign eq_data = eq_bus.data;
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
  assign cfg_bus.ffe = cfg_ffe;

  dfy_ffe #(
      .TAPS(TAPS)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .sample(sample_bus.ffe),
      .eq(eq_bus.src),
      .err(err_bus.sink),
      .loop(loop_bus.unit),
      .cfg(cfg_bus.ffe_unit)
  );

endmodule

// DFE and slicer with flat ports, for unit layout
module dfy_pnr_dfe_slicer
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = DFE_TAPS
) (
    input logic clk,
    input logic rst_n,
    input logic eq_valid,
    input logic signed [Z_W-1:0] eq_data,
    input logic signed [Z_W-1:0] sample_bw_slicer,
    output logic err_valid,
    output sym_t err_decision,
    output logic signed [Z_W-1:0] err_slicer_in,
    output logic signed [ERR_W-1:0] err_error,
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
    input dfe_cfg_t cfg_dfe,
    output logic cfg_large_err
);

  dfy_eq_if eq_bus ();
  dfy_sample_if sample_bus ();
  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  dfy_cfg_if cfg_bus ();

  assign eq_bus.valid = eq_valid;
  assign eq_bus.data = eq_data;
  assign sample_bus.bw_slicer = sample_bw_slicer;
  assign err_valid = err_bus.valid;
  assign err_decision = err_bus.decision;
  assign err_slicer_in = err_bus.slicer_in;
  assign err_error = err_bus.error;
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
  assign cfg_bus.dfe = cfg_dfe;
  assign cfg_large_err = cfg_bus.large_err;

  dfy_dfe_slicer #(
      .TAPS(TAPS)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .eq(eq_bus.dst),
      .sample(sample_bus.dfe),
      .err(err_bus.src),
      .loop(loop_bus.unit),
      .cfg(cfg_bus.dfe_unit)
  );

endmodule

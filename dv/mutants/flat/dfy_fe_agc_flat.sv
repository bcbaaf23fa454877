// AGC loop with flat ports for the equivalence proof
module dfy_fe_agc_flat
  import dfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic signed [X_W-1:0] sample,
    input logic sample_valid,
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
    input fe_cfg_t fe_cfg,
    output logic [AGC_GAIN_W-1:0] gain
);

  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();

  dfy_pnr_err_ports #(
      .MODPORT("src")
  ) u_err_src (
      .bus(err_bus.src),
      .valid_in(err_valid),
      .decision_in(err_decision),
      .slicer_in_in(err_slicer_in),
      .error_in(err_error)
  );

  dfy_pnr_loop_ports #(
      .MODPORT("seq")
  ) u_loop_seq (
      .bus(loop_bus.seq),
      .mode_in(loop_mode),
      .shift_in(loop_shift),
      .restart_in(loop_restart)
  );

  dfy_pnr_loop_ports #(
      .MODPORT("regs")
  ) u_loop_regs (
      .bus(loop_bus.regs),
      .freeze_in(loop_freeze),
      .force_valid_in(loop_force_valid),
      .force_index_in(loop_force_index),
      .force_data_in(loop_force_data),
      .snap_req_in(loop_snap_req),
      .read_index_in(loop_read_index),
      .read_data_out(loop_read_data),
      .sat_event_out(loop_sat_event)
  );

  dfy_fe_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .sample(sample),
      .sample_valid(sample_valid),
      .err(err_bus.sink),
      .loop(loop_bus.unit),
      .fe_cfg(fe_cfg),
      .gain(gain)
  );

endmodule

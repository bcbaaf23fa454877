// FFE adaptation with flat ports for the equivalence proof
module dfy_ffe_adapt_flat
  import dfy_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  sample_valid,
    input  logic signed [                X_W-1:0] sample_data,
    input  logic                                  err_valid,
    input  sym_t                                  err_decision,
    input  logic signed [                Z_W-1:0] err_slicer_in,
    input  logic signed [              ERR_W-1:0] err_error,
    input  loop_mode_e                            loop_mode,
    input  logic        [            SHIFT_W-1:0] loop_shift,
    input  logic                                  loop_restart,
    input  logic                                  loop_freeze,
    input  logic                                  loop_force_valid,
    input  logic        [         COEF_IDX_W-1:0] loop_force_index,
    input  logic        [             WORD_W-1:0] loop_force_data,
    input  logic                                  loop_snap_req,
    input  logic        [         COEF_IDX_W-1:0] loop_read_index,
    output logic        [             WORD_W-1:0] loop_read_data,
    output logic                                  loop_sat_event,
    input  ffe_cfg_t                              ffe_cfg,
    output logic        [FFE_TAPS*FFE_COEF_W-1:0] coef_flat
);

  dfy_err_if err_bus ();
  dfy_loop_if loop_bus ();
  logic signed [FFE_COEF_W-1:0] coef[FFE_TAPS];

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

  for (genvar tap = 0; tap < FFE_TAPS; tap++) begin : g_coef
    assign coef_flat[tap*FFE_COEF_W+:FFE_COEF_W] = coef[tap];
  end

  dfy_ffe_adapt u_adapt (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_data (sample_data),
      .err         (err_bus.sink),
      .loop        (loop_bus.unit),
      .ffe_cfg     (ffe_cfg),
      .coef        (coef)
  );

endmodule

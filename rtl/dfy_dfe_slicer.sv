// DFE and slicer unit: look-ahead datapath, tap adaptation and the large-error flag.
// The datapath turns each FFE output into a decision, slicer input and error two clocks
// later on the error bus. The adaptation block feeds its taps back in Z units.
module dfy_dfe_slicer
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = DFE_TAPS
) (
    input logic               clk,
    input logic               rst_n,
          dfy_eq_if.dst       eq,
          dfy_sample_if.dfe   sample,
          dfy_err_if.src      err,
          dfy_loop_if.unit    loop,
          dfy_cfg_if.dfe_unit cfg
);

  logic [TAPS-1:0][Z_W-1:0] taps;
  logic err_valid;
  logic [1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;

  dfy_dfe_core #(
      .TAPS   (TAPS),
      .DATA_W (Z_W),
      .LEVEL_W(LEVEL_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (eq.valid),
      .in_data      (eq.data),
      .in_bw        (sample.bw_slicer),
      .taps         (taps),
      .level        (cfg.dfe.slicer_level),
      .out_valid    (err_valid),
      .out_decision (err_decision),
      .out_slicer_in(err_slicer_in),
      .out_error    (err_error)
  );

  assign err.valid = err_valid;
  assign err.decision = err_decision;
  assign err.slicer_in = err_slicer_in;
  assign err.error = err_error;

  dfy_dfe_adapt #(
      .TAPS(TAPS)
  ) u_adapt (
      .clk          (clk),
      .rst_n        (rst_n),
      .err_valid    (err_valid),
      .err_decision (err_decision),
      .err_error    (err_error),
      .mode         (loop.mode),
      .shift        (loop.shift),
      .restart      (loop.restart),
      .freeze       (loop.freeze),
      .force_valid  (loop.force_valid),
      .force_index  (loop.force_index),
      .force_data   (loop.force_data),
      .snap_req     (loop.snap_req),
      .read_index   (loop.read_index),
      .leak_shift   (cfg.dfe.leak_shift),
      .leak_interval(cfg.dfe.leak_interval),
      .taps         (taps),
      .read_data    (loop.read_data),
      .sat_event    (loop.sat_event)
  );

  // Large-error flag, one clock after the error bus
  logic large_err_q;
  logic signed [ERR_W-1:0] large_thresh;
  assign large_thresh = ERR_W'($unsigned(cfg.dfe.large_err_thresh));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      large_err_q <= 1'b0;
    end else begin
      large_err_q <= err_valid && ((err_error > large_thresh) || (err_error < -large_thresh));
    end
  end
  assign cfg.large_err = large_err_q;

endmodule

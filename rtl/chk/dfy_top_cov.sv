// Cover points of the loops, slips and front end, seen at the interfaces of the top
module dfy_top_cov
  import dfy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input loop_mode_e [NUM_LOOPS-1:0] modes,
    input logic       [NUM_LOOPS-1:0] freeze,
    input logic       [NUM_LOOPS-1:0] sat_event,
    input logic       [NUM_LOOPS-1:0] force_valid,
    input logic       [NUM_LOOPS-1:0] snap_req,
    input logic                       agc_force_en,
    input logic                       pi_force_en,
    input logic                       slip_fwd,
    input logic                       slip_bwd,
    input logic                       adc_clip
);

  // The echo canceller corrects the 79 samples after a slip, so an opposite slip inside them overlaps
  localparam int unsigned SLIP_WINDOW = 78;
  localparam int unsigned WINDOW_W = $clog2(SLIP_WINDOW + 1);

  logic [NUM_LOOPS-1:0] active;
  logic [ WINDOW_W-1:0] fwd_window;
  logic [ WINDOW_W-1:0] bwd_window;

  for (genvar loop = 0; loop < NUM_LOOPS; loop++) begin : g_active
    assign active[loop] = modes[loop] != MODE_HOLD && !freeze[loop];
  end

  // The timing loop has no coefficient force, and only the EC, FFE and DFE take snapshots
  logic unused_bits;
  assign unused_bits = ^{active[LOOP_TR:LOOP_BW], force_valid[LOOP_TR], snap_req[LOOP_TR:LOOP_AGC]};

  // Slip windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_window <= '0;
      bwd_window <= '0;
    end else begin
      if (slip_fwd) fwd_window <= WINDOW_W'(SLIP_WINDOW);
      else if (fwd_window != '0) fwd_window <= fwd_window - WINDOW_W'(1);
      if (slip_bwd) bwd_window <= WINDOW_W'(SLIP_WINDOW);
      else if (bwd_window != '0) bwd_window <= bwd_window - WINDOW_W'(1);
    end
  end

  // Saturation, one event of each loop
  c_sat_ec :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_EC]);

  c_sat_ffe :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_FFE]);

  c_sat_dfe :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_DFE]);

  c_sat_agc :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_AGC]);

  c_sat_bw :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_BW]);

  c_sat_ofs :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_OFS]);

  c_sat_tr :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event[LOOP_TR]);

  // Forces of each loop
  c_force_ec :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_EC]);

  c_force_ffe :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_FFE]);

  c_force_dfe :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_DFE]);

  c_force_agc :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_AGC]);

  c_force_bw :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_BW]);

  c_force_ofs :
  cover property (@(posedge clk) disable iff (!rst_n) force_valid[LOOP_OFS]);

  c_force_agc_gain :
  cover property (@(posedge clk) disable iff (!rst_n) agc_force_en);

  c_force_tr :
  cover property (@(posedge clk) disable iff (!rst_n) pi_force_en);

  // Snapshots while a loop adapts
  c_snapshot_ec_adapting :
  cover property (@(posedge clk) disable iff (!rst_n) snap_req[LOOP_EC] && active[LOOP_EC]);

  c_snapshot_ffe_adapting :
  cover property (@(posedge clk) disable iff (!rst_n) snap_req[LOOP_FFE] && active[LOOP_FFE]);

  c_snapshot_dfe_adapting :
  cover property (@(posedge clk) disable iff (!rst_n) snap_req[LOOP_DFE] && active[LOOP_DFE]);

  // Master slips
  c_slip_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_fwd);

  c_slip_bwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_bwd);

  c_slip_fwd_then_bwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_bwd && fwd_window != '0);

  c_slip_bwd_then_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_fwd && bwd_window != '0);

  // ADC clipping while the AGC is blind
  c_clip_agc_blind :
  cover property (@(posedge clk) disable iff (!rst_n)
      adc_clip && modes[LOOP_AGC] == MODE_TRAIN && active[LOOP_AGC]);

endmodule

// Front-end checks: pipeline latency against LAT_FE, LAT_FE_ECHO and
// LAT_FE_RESIDUAL, valid and bubble propagation, clip flag, AGC force and
// held loop states and the slicer-wander limit. Accumulator saturation is checked per accumulator.
module dfy_frontend_chk
  import dfy_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [     ADC_W-1:0] adc_data,
    input logic                         slip_fwd,
    input logic signed [  SAMPLE_W-1:0] estimate,
    input logic signed [  SAMPLE_W-1:0] residual,
    input logic                         sample_valid,
    input logic signed [       X_W-1:0] sample_data,
    input logic signed [       Z_W-1:0] bw_slicer,
    input logic        [   LEVEL_W-1:0] slicer_level,
    input logic                         err_valid,
    input logic signed [     ERR_W-1:0] err_error,
    input logic                         adc_clip,
    input logic signed [  SAMPLE_W-1:0] offset,
    input logic signed [  SAMPLE_W-1:0] train_correction,
    input logic        [AGC_GAIN_W-1:0] gain,
    input logic                         agc_force_en,
    input logic        [AGC_GAIN_W-1:0] agc_force_gain,
    input loop_mode_e                   bw_mode,
    input logic                         bw_freeze,
    input logic                         bw_restart,
    input logic                         bw_force,
    input loop_mode_e                   ofs_mode,
    input logic                         ofs_freeze,
    input logic                         ofs_restart,
    input logic                         ofs_force,
    input loop_mode_e                   agc_mode,
    input logic                         agc_freeze,
    input logic                         agc_restart,
    input logic                         agc_force
);

  localparam int unsigned LIVE_W = 3;
  localparam int unsigned ADC_FULL_POS = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_FULL_NEG = -(1 << (ADC_W - 1));
  localparam longint X_MAX = (64'sd1 <<< (X_W - 1)) - 1;
  localparam longint X_MIN = -(64'sd1 <<< (X_W - 1));

  // checker's own view of the pipeline: clocks since reset and bubbles
  logic [LIVE_W-1:0] live_q;
  logic [LAT_AFE_NOMINAL-1:0] slip_q;
  logic [LAT_FE-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      slip_q  <= '0;
      valid_q <= '0;
    end else begin
      if (live_q != '1) begin
        live_q <= live_q + 1'b1;
      end
      slip_q  <= {slip_q[LAT_AFE_NOMINAL-2:0], slip_fwd};
      valid_q <= {valid_q[LAT_FE-2:0], !slip_q[LAT_AFE_NOMINAL-1]};
    end
  end

  function automatic int sat_sample_int(input int value);
    return int'(sat_sample(32'(value)));
  endfunction

  function automatic int corrected_of(input logic [ADC_W-1:0] adc, input int ofs);
    return sat_sample_int(int'($signed(adc)) * 4 - ofs);
  endfunction

  function automatic int x_of(input int res, input int gain_value);
    longint product;
    longint scaled;
    product = longint'(res) * longint'(gain_value);
    scaled  = (product + 2048) >>> 12;
    if (scaled > X_MAX) begin
      return int'(X_MAX);
    end
    if (scaled < X_MIN) begin
      return int'(X_MIN);
    end
    return int'(scaled);
  endfunction

  // reference stages, timed by the pipeline contract
  logic [ADC_W-1:0] adc_m;
  int corrected_m;
  int residual_m;
  int product_residual_m;
  int product_gain_m;
  int x_m;

  always_ff @(posedge clk) begin
    adc_m <= adc_data;
    corrected_m <= corrected_of(adc_m, int'(offset));
    residual_m <= sat_sample_int(corrected_m - int'(estimate) - int'(train_correction));
    product_residual_m <= residual_m;
    product_gain_m <= int'({1'b0, gain});
    x_m <= x_of(product_residual_m, product_gain_m);
  end

  // latency: output valid LAT_FE clocks after the accepted ADC cycle
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q >= LIVE_W'(LAT_FE)) |-> sample_valid == valid_q[LAT_FE-1]);

  a_valid_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q < LIVE_W'(LAT_FE)) |-> !sample_valid);

  // bubble: the sample of the first slip cycle reaches the output invalid
  a_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_fwd ##1 (live_q >= LIVE_W'(LAT_FE)) [* (LAT_AFE_NOMINAL + LAT_FE)] |-> !sample_valid);

  // residual: ADC during m, offset during m+1, estimate during m+2, out during m+3
  a_residual_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q >= LIVE_W'(LAT_FE_RESIDUAL)) |-> int'(residual) == residual_m);

  // AGC output: gain during m+3, output during m+5
  a_sample_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q >= LIVE_W'(LAT_FE)) |-> int'(sample_data) == x_m);

  a_clip :
  assert property (@(posedge clk) disable iff (!rst_n) (live_q >= 1) |=> adc_clip == $past(
      (32'(adc_data) == ADC_FULL_POS) || (int'($signed(adc_data)) == ADC_FULL_NEG)
  ));

  // AGC force holds the gain
  a_agc_force :
  assert property (@(posedge clk) disable iff (!rst_n) agc_force_en |=> gain == $past(
      agc_force_gain
  ));

  // held states
  a_ofs_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ofs_freeze || (ofs_mode == MODE_HOLD)) && !ofs_restart && !ofs_force |=> $stable(
      offset
  ));

  a_agc_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q != '0) && (agc_freeze || (agc_mode == MODE_HOLD)) && !agc_restart && !agc_force
        && !agc_force_en |=> $stable(
      gain
  ));

  a_bw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bw_freeze || (bw_mode == MODE_HOLD)) && !bw_restart && !bw_force
        |=> $stable(
      train_correction
  ) && $stable(
      bw_slicer
  ));

  a_bw_train_holds_slicer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bw_mode == MODE_TRAIN) && !bw_restart && !bw_force |=> $stable(
      bw_slicer
  ));

  // A correction at 3/8 of the level or beyond never moves further out. The
  // bound in Z units is rounded up, so the checker never needs the fraction.
  longint bw_limit;
  assign bw_limit = (3 * longint'(slicer_level) + 7) / 8;

  a_bw_slicer_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bw_restart && !bw_force && err_valid &&
        ((longint'(bw_slicer) >= bw_limit && err_error > 0) ||
         (longint'(bw_slicer) <= -bw_limit - 1 && err_error < 0))
        |=> $stable(
      bw_slicer
  ));

  a_bw_track_holds_train :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bw_mode inside {MODE_TRACK, MODE_TRACK_FD}) && !bw_restart && !bw_force
        |=> $stable(
      train_correction
  ));

endmodule

// Bound checker for the DFE and slicer
module dfy_dfe_slicer_chk
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = DFE_TAPS
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           eq_valid,
    input logic signed [                Z_W-1:0]          eq_data,
    input logic signed [                Z_W-1:0]          bw_slicer,
    input logic                                           err_valid,
    input sym_t                                           err_decision,
    input logic signed [                Z_W-1:0]          err_slicer_in,
    input logic signed [              ERR_W-1:0]          err_error,
    input logic        [            LEVEL_W-1:0]          slicer_level,
    input logic        [              ERR_W-2:0]          large_err_thresh,
    input logic                                           large_err,
    input logic        [               TAPS-1:0][Z_W-1:0] taps,
    input logic signed [          DFE_ACC_W-1:0]          acc             [  TAPS],
    input logic                                           update,
    input logic                                           leak_now,
    input logic        [            SHIFT_W-1:0]          leak_shift,
    input logic signed [ERR_W+DFE_COEF_FRAC-1:0]          inc,
    input sym_t                                           regressor       [1:TAPS],
    input logic                                           restart,
    input logic                                           force_valid,
    input logic        [         COEF_IDX_W-1:0]          force_index,
    input logic        [             WORD_W-1:0]          force_data,
    input logic                                           sat_event
);

  localparam int unsigned RING = 16;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned WIDE_W = 32;
  localparam longint AccMax = (64'sd1 <<< (DFE_ACC_W - 1)) - 1;
  localparam longint AccMin = -AccMax - 1;
  localparam longint ZMax = (64'sd1 <<< (Z_W - 1)) - 1;
  localparam longint ZMin = -ZMax - 1;

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint sym_value(input sym_t s);
    case (s)
      SYM_POS: return 1;
      SYM_NEG: return -1;
      default: return 0;
    endcase
  endfunction

  // Latency of the error bus
  logic valid_d1;
  logic valid_d2;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
    end else begin
      valid_d1 <= eq_valid;
      valid_d2 <= valid_d1;
    end
  end

  assert_latency :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid == valid_d2);

  // Direct-form reference on symbol-indexed rings. Tap k of symbol n is the value seen at the
  // arrival of symbol n-k+1, and the decisions are the unit's own past decisions.
  logic [WIDE_W-1:0] arrivals;
  logic [WIDE_W-1:0] outputs;
  longint front[RING];
  logic [TAPS-1:0][Z_W-1:0] tap_ring[RING];
  sym_t decision_ring[RING];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= '0;
      outputs  <= '0;
    end else begin
      if (eq_valid) begin
        arrivals <= arrivals + 1;
        front[arrivals[RING_W-1:0]] <= longint'(eq_data) - longint'(bw_slicer);
        tap_ring[arrivals[RING_W-1:0]] <= taps;
      end
      if (err_valid) begin
        outputs <= outputs + 1;
        decision_ring[outputs[RING_W-1:0]] <= err_decision;
      end
    end
  end

  longint direct_sum;
  always_comb begin
    direct_sum = front[outputs[RING_W-1:0]];
    for (int k = 1; k <= TAPS; k++) begin
      if (outputs >= WIDE_W'(k)) begin
        direct_sum = direct_sum - longint'($signed(tap_ring[RING_W'(outputs-WIDE_W'(k-1))][k-1])) *
            sym_value(decision_ring[RING_W'(outputs-WIDE_W'(k))]);
      end
    end
  end

  assert_direct_form :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_valid |-> longint'(err_slicer_in) == clamp(
      direct_sum, ZMin, ZMax
  ));

  // Slicer and error, with the level of the slicing cycle
  logic [LEVEL_W-1:0] level_q;
  always_ff @(posedge clk) level_q <= slicer_level;

  longint half_level;
  longint expected_decision;
  assign half_level = longint'(level_q) >>> 1;
  assign expected_decision = (longint'(err_slicer_in) > half_level) ? 1 :
      (longint'(err_slicer_in) < -half_level) ? -1 : 0;

  assert_slicer :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> sym_value(
      err_decision
  ) == expected_decision);

  assert_error :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> longint'(err_error) == clamp(
      longint'(err_slicer_in) - longint'(level_q) * expected_decision, ZMin, ZMax
  ));

  // Large-error flag
  logic large_expected;
  assign large_expected = err_valid &&
      ((longint'(err_error) > longint'(large_err_thresh)) ||
       (longint'(err_error) < -longint'(large_err_thresh)));

  assert_large_err :
  assert property (@(posedge clk) disable iff (!rst_n) large_expected |=> large_err);

  assert_large_err_only :
  assert property (@(posedge clk) disable iff (!rst_n) !large_expected |=> !large_err);

  // Accumulators never wrap, and a force wins
  longint exact[TAPS];
  logic [TAPS-1:0] forced;
  logic [TAPS-1:0] clip;
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      exact[k] = longint'(acc[k]) + longint'(inc) * sym_value(regressor[k+1]);
      if (leak_now) exact[k] = exact[k] - (longint'(acc[k]) >>> leak_shift);
      forced[k] = force_valid && (force_index == COEF_IDX_W'(k));
      clip[k]   = update && !forced[k] && ((exact[k] > AccMax) || (exact[k] < AccMin));
    end
  end

  // Previous-cycle copies, kept here because $past of an array element is not portable
  longint exact_q[TAPS];
  logic signed [DFE_ACC_W-1:0] acc_q[TAPS];
  longint force_q;
  always_ff @(posedge clk) begin
    for (int k = 0; k < TAPS; k++) begin
      exact_q[k] <= exact[k];
      acc_q[k]   <= acc[k];
    end
    force_q <= clamp(longint'($signed(force_data)), AccMin, AccMax);
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    assert_saturation :
    assert property (@(posedge clk) disable iff (!rst_n)
                     update && !forced[k] |=> longint'(acc[k]) == clamp(
        exact_q[k], AccMin, AccMax
    ));

    assert_force_wins :
    assert property (@(posedge clk) disable iff (!rst_n) forced[k] |=> longint'(acc[k]) == force_q);

    assert_restart :
    assert property (@(posedge clk) disable iff (!rst_n) restart && !forced[k] |=> acc[k] == '0);

    assert_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !update && !restart && !forced[k] |=> acc[k] == acc_q[k]);
  end

  // A clamped force counts like a clamped update
  longint force_word;
  longint force_limited;
  logic   force_clip;
  assign force_word = longint'($signed(force_data));
  assign force_limited = clamp(force_word, AccMin, AccMax);
  assign force_clip = (|forced) && (force_limited != force_word);

  assert_sat_event :
  assert property (@(posedge clk) disable iff (!rst_n) (|clip) || force_clip |=> sat_event);

  assert_sat_event_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(|clip) && !force_clip |=> !sat_event);

endmodule

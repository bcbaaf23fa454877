// FFE checks: LAT_FFE_PIPE latency of data and valid, the anchored main
// tap, force priority, saturation of every coefficient accumulator and its
// event, freeze, error alignment, snapshot and readback
module dfy_ffe_chk
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS   = FFE_TAPS,
    parameter int unsigned STEP_W = ERR_W + FFE_COEF_FRAC + FFE_ACC_W - FFE_COEF_W - 9 + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sample_valid,
    input logic signed [       X_W-1:0] sample_data,
    input logic                         eq_valid,
    input logic signed [       Z_W-1:0] eq_data,
    input logic                         err_valid,
    input logic                         aligned_valid,
    input logic signed [FFE_COEF_W-1:0] coef         [TAPS],
    input logic signed [ FFE_ACC_W-1:0] acc          [TAPS],
    input logic signed [ FFE_ACC_W-1:0] shadow       [TAPS],
    input logic signed [    STEP_W-1:0] increment    [TAPS],
    input logic signed [ FFE_ACC_W-1:0] leak         [TAPS],
    input logic                         active,
    input logic        [ FFE_POS_W-1:0] main_pos,
    input logic        [FFE_COEF_W-1:0] main_value,
    input loop_mode_e                   mode,
    input logic                         freeze,
    input logic                         restart,
    input logic                         force_valid,
    input logic        [COEF_IDX_W-1:0] force_index,
    input logic        [    WORD_W-1:0] force_data,
    input logic                         snap_req,
    input logic        [COEF_IDX_W-1:0] read_index,
    input logic        [    WORD_W-1:0] read_data,
    input logic                         sat_event
);

  localparam int unsigned LIVE_W = 3;
  localparam longint ACC_MAX = (64'sd1 <<< (FFE_ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(64'sd1 <<< (FFE_ACC_W - 1));
  localparam int unsigned OUT_SHIFT = FFE_COEF_FRAC - Z_FRAC;

  function automatic longint clamp(input longint value);
    if (value > ACC_MAX) begin
      return ACC_MAX;
    end
    if (value < ACC_MIN) begin
      return ACC_MIN;
    end
    return value;
  endfunction

  // checker's own delay line and expected output
  logic [LIVE_W-1:0] live_q;
  logic [LAT_FFE_PIPE-1:0] valid_q;
  int line_q[TAPS];
  int expected;
  int expected_q[LAT_FFE_PIPE-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      valid_q <= '0;
    end else begin
      if (live_q != '1) begin
        live_q <= live_q + 1'b1;
      end
      valid_q <= {valid_q[LAT_FFE_PIPE-2:0], sample_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        line_q[tap] <= 0;
      end
    end else if (sample_valid) begin
      line_q[0] <= int'(sample_data);
      for (int tap = 1; tap < TAPS; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
    end
  end

  always_comb begin
    longint total;
    total = 0;
    for (int tap = 0; tap < TAPS; tap++) begin
      total += longint'(line_q[tap]) * longint'(coef[tap]);
    end
    expected = int'(sat_z(32'(total >>> OUT_SHIFT)));
  end

  // multiplier inputs during t+1 give the output during t+4
  always_ff @(posedge clk) begin
    expected_q[0] <= expected;
    for (int stage = 1; stage < LAT_FFE_PIPE - 1; stage++) begin
      expected_q[stage] <= expected_q[stage-1];
    end
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid == valid_q[LAT_FFE_PIPE-1]);

  a_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q >= LIVE_W'(LAT_FFE_PIPE)) |-> int'(eq_data) == expected_q[LAT_FFE_PIPE-2]);

  // every error belongs to a valid sample
  a_error_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> aligned_valid);

  a_active_needs_error :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> $past(
      err_valid
  ) && (mode != MODE_HOLD) && !freeze);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(read_index) >= TAPS) |=> read_data == '0);

  // previous-cycle copies; $past inside a generate loop is avoided on purpose
  // because Verilator shares its sample register between iterations
  logic restart_q;
  logic active_q;
  logic snap_q;
  logic [COEF_IDX_W-1:0] read_index_q;
  logic [FFE_COEF_W-1:0] main_value_q;
  longint force_ideal;
  longint force_ideal_q;
  longint force_limited;
  logic [TAPS-1:0] tap_sat;
  logic sat_expected_q;

  assign force_ideal   = longint'($signed(force_data));
  assign force_limited = clamp(force_ideal);

  always_ff @(posedge clk) begin
    restart_q <= restart;
    active_q <= active;
    snap_q <= snap_req;
    read_index_q <= read_index;
    main_value_q <= main_value;
    force_ideal_q <= force_ideal;
  end

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    logic anchored;
    logic forced;
    logic signed [FFE_ACC_W-1:0] acc_tap;
    logic signed [FFE_ACC_W-1:0] shadow_tap;
    longint update_ideal;
    longint update_limited;
    logic anchored_q;
    logic forced_q;
    logic signed [FFE_ACC_W-1:0] acc_tap_q;
    logic signed [FFE_ACC_W-1:0] shadow_tap_q;
    longint update_ideal_q;

    assign anchored = (32'(main_pos) == tap);
    assign forced = force_valid && (32'(force_index) == tap);
    assign acc_tap = acc[tap];
    assign shadow_tap = shadow[tap];
    assign update_ideal = longint'(acc_tap) + longint'(increment[tap]) - longint'(leak[tap]);

    // clamped force or clamped update, whichever the tap takes
    assign update_limited = clamp(update_ideal);
    assign tap_sat[tap] = !anchored && !restart &&
        (forced ? (force_limited != force_ideal) : (active && (update_limited != update_ideal)));

    always_ff @(posedge clk) begin
      anchored_q <= anchored;
      forced_q <= forced;
      acc_tap_q <= acc_tap;
      shadow_tap_q <= shadow_tap;
      update_ideal_q <= update_ideal;
    end

    // main tap always holds the programmed value
    a_main_tap :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && anchored_q |-> acc_tap == {main_value_q, 8'h00});

    a_main_coef :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && anchored_q |-> coef[tap] == main_value_q);

    a_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !anchored_q && restart_q |-> acc_tap == '0);

    // force wins over the update of the same coefficient
    a_force :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !anchored_q && !restart_q && forced_q
          |-> longint'(acc_tap) == clamp(
        force_ideal_q
    ));

    // saturation, never a wrap
    a_update :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !anchored_q && !restart_q && !forced_q && active_q
          |-> longint'(acc_tap) == clamp(
        update_ideal_q
    ));

    a_update_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !anchored_q && !restart_q && !forced_q && active_q
          && (clamp(
        update_ideal_q
    ) != update_ideal_q) |-> sat_event);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !anchored_q && !restart_q && !forced_q && !active_q
          |-> acc_tap == acc_tap_q);

    a_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && snap_q |-> shadow_tap == acc_tap_q);

    a_snapshot_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && !snap_q |-> shadow_tap == shadow_tap_q);

    a_readback :
    assert property (@(posedge clk) disable iff (!rst_n)
      (live_q != '0) && (32'(read_index_q) == tap) |-> read_data == WORD_W'(shadow_tap_q));
  end

  // one event per clock with any clamped tap, and none without
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_expected_q <= 1'b0;
    end else begin
      sat_expected_q <= |tap_sat;
    end
  end

  a_sat_event :
  assert property (@(posedge clk) disable iff (!rst_n) (live_q != '0) |-> sat_event == sat_expected_q);

  a_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |-> !active);

endmodule

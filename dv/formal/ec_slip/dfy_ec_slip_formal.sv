// Master echo estimate across slips against the direct form of the shifted taps
module dfy_ec_slip_formal
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = 4,
    parameter int unsigned LOAD_CYCLES = 8
) (
    input logic                          clk,
    input sym_t                          tx_symbol,
    input logic                          slip_fwd,
    input logic                          slip_bwd,
    input logic                          force_request,
    input logic        [ COEF_IDX_W-1:0] force_index,
    input logic                          restart_request,
    input logic        [  EC_BULK_W-1:0] bulk_delay,
    input loop_mode_e                    mode,
    input logic        [    SHIFT_W-1:0] shift,
    input logic                          snap_req,
    input logic        [ COEF_IDX_W-1:0] read_index,
    input logic                          err_valid,
    input logic signed [      ERR_W-1:0] err_error,
    input logic signed [   SAMPLE_W-1:0] residual,
    input logic        [    SHIFT_W-1:0] leak_shift,
    input logic        [           15:0] leak_interval,
    input logic        [EC_TAIL_K2_W-1:0] tail_k2,
    input logic                          tail_add,
    input logic        [  FFE_POS_W-1:0] main_pos,
    input logic                          tx_active
);

  localparam int unsigned SLIP_DELAY = LAT_AFE_NOMINAL + LAT_FE_ECHO - 2;
  localparam int unsigned HISTORY_LEN = (1 << EC_BULK_W) + TAPS;
  localparam int unsigned APART_W = $clog2(PI_STEPS + 1);
  localparam logic [APART_W-1:0] FullTurn = APART_W'(PI_STEPS);
  localparam int unsigned QUIET_W = $clog2(TAPS + 2);
  localparam logic [QUIET_W-1:0] QuietNeeded = QUIET_W'(TAPS + 1);
  localparam int unsigned CYCLE_W = $clog2(LOAD_CYCLES + 2);
  localparam logic [CYCLE_W-1:0] LoadEnd = CYCLE_W'(LOAD_CYCLES + 1);
  localparam int unsigned SUM_W = EC_CHAIN_W + $clog2(TAPS + 1);
  localparam int unsigned OUT_SUM_W = 27;
  localparam int unsigned DROP = EC_COEF_FRAC - EC_CHAIN_FRAC;
  localparam int ChainMax = (1 <<< (EC_CHAIN_W - 1)) - 1;
  localparam logic signed [SUM_W-1:0] SampleHigh = SUM_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SampleLow = -SampleHigh - SUM_W'(1);

  // Chain rounding, ternary product and output saturation
  function automatic logic signed [SUM_W-1:0] rho(input logic signed [EC_COEF_W-1:0] w);
    logic signed [EC_COEF_W:0] rounded;
    rounded = ((EC_COEF_W + 1)'(w) + (EC_COEF_W + 1)'(1 << (DROP - 1))) >>> DROP;
    return (rounded > (EC_COEF_W + 1)'(ChainMax)) ? SUM_W'(ChainMax) : SUM_W'(rounded);
  endfunction

  function automatic logic signed [SUM_W-1:0] times_symbol(input logic signed [SUM_W-1:0] value,
                                                          input sym_t symbol);
    case (symbol)
      SYM_POS: return value;
      SYM_NEG: return -value;
      default: return '0;
    endcase
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_sample_of(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] scaled;
    scaled = sum >>> EC_CHAIN_FRAC;
    if (scaled > SampleHigh) return SAMPLE_W'(SampleHigh);
    if (scaled < SampleLow) return SAMPLE_W'(SampleLow);
    return SAMPLE_W'(scaled);
  endfunction

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;
  logic [CYCLE_W-1:0] cycle_q = '0;

  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (cycle_q != LoadEnd) cycle_q <= cycle_q + 1'b1;
  end

  // Tap values: forces and restarts in the first LOAD_CYCLES cycles only, each index with its own
  // value. The values are 1, 16, 256, 4096 and 65536 in chain units, so a wrong multiple of one
  // of them (below 16) cannot be made up by the others.
  logic force_valid;
  logic restart;
  logic [WORD_W-1:0] force_data;

  assign force_valid = force_request && cycle_q != LoadEnd;
  assign restart = restart_request && cycle_q != LoadEnd;

  always_comb begin
    if (32'(force_index) < TAPS) force_data = WORD_W'(64) << (4 * force_index);
    else force_data = WORD_W'(64) << (4 * TAPS);
  end

  // Bulk delay, any value, held through the run
  logic [EC_BULK_W-1:0] bulk_q;
  always_ff @(posedge clk) if (!started) bulk_q <= bulk_delay;

  // Slips as the code slew allows: never both at once, and two in one direction either have one
  // the other way between them or lie a full turn apart
  logic last_fwd_q = 1'b0;
  logic last_bwd_q = 1'b0;
  logic [APART_W-1:0] since_fwd_q = FullTurn;
  logic [APART_W-1:0] since_bwd_q = FullTurn;

  always_ff @(posedge clk) begin
    if (slip_fwd || slip_bwd) begin
      last_fwd_q <= slip_fwd;
      last_bwd_q <= slip_bwd;
    end

    if (slip_fwd) since_fwd_q <= APART_W'(1);
    else if (since_fwd_q != FullTurn) since_fwd_q <= since_fwd_q + 1'b1;

    if (slip_bwd) since_bwd_q <= APART_W'(1);
    else if (since_bwd_q != FullTurn) since_bwd_q <= since_bwd_q + 1'b1;
  end

  always_comb begin
    assume (!(slip_fwd && slip_bwd));
    if (slip_fwd && last_fwd_q) assume (since_fwd_q == FullTurn);
    if (slip_bwd && last_bwd_q) assume (since_bwd_q == FullTurn);
  end

  // Unit in the master role, adaptation frozen, tail state off (K1 = 0)
  dfy_echo_if echo ();
  dfy_err_if err ();
  dfy_loop_if loop ();
  dfy_timing_if timing ();
  dfy_cfg_if cfg ();

  assign echo.residual = residual;
  assign err.valid = err_valid;
  assign err.error = err_error;
  assign err.decision = SYM_ZERO;
  assign err.slicer_in = '0;

  assign loop.mode = mode;
  assign loop.shift = shift;
  assign loop.restart = restart;
  assign loop.freeze = 1'b1;
  assign loop.force_valid = force_valid;
  assign loop.force_index = force_index;
  assign loop.force_data = force_data;
  assign loop.snap_req = snap_req;
  assign loop.read_index = read_index;

  assign timing.role_master = 1'b1;
  assign timing.slip_fwd = slip_fwd;
  assign timing.slip_bwd = slip_bwd;

  assign cfg.ec.bulk_delay = bulk_q;
  assign cfg.ec.leak_shift = leak_shift;
  assign cfg.ec.leak_interval = leak_interval;
  assign cfg.ec.tail_k1 = '0;
  assign cfg.ec.tail_k2 = tail_k2;
  assign cfg.ec.tail_add = tail_add;
  assign cfg.ffe.main_pos = main_pos;
  assign cfg.ffe.main_value = '0;
  assign cfg.ffe.leak_shift = '0;
  assign cfg.ffe.leak_interval = '0;
  assign cfg.tx_active = tx_active;

  dfy_echo_canceller #(
      .TAPS(TAPS)
  ) u_ec (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_symbol(tx_symbol),
      .echo     (echo.ec),
      .err      (err.sink),
      .loop     (loop.unit),
      .timing   (timing.ec),
      .cfg      (cfg.ec_unit)
  );

  // Transmit symbols, history_q[i] = s[c-1-i], an illegal code counting as 0
  sym_t history_q[HISTORY_LEN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < HISTORY_LEN; i++) history_q[i] <= SYM_ZERO;
    end else begin
      history_q[0] <= (tx_symbol == SYM_ILLEGAL) ? SYM_ZERO : tx_symbol;
      for (int i = 1; i < HISTORY_LEN; i++) history_q[i] <= history_q[i-1];
    end
  end

  // Realignment 2 clocks after the slip
  logic realign_fwd_q[SLIP_DELAY];
  logic realign_bwd_q[SLIP_DELAY];
  logic realign_fwd;
  logic realign_bwd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLIP_DELAY; i++) begin
        realign_fwd_q[i] <= 1'b0;
        realign_bwd_q[i] <= 1'b0;
      end
    end else begin
      realign_fwd_q[0] <= slip_fwd;
      realign_bwd_q[0] <= slip_bwd;
      for (int i = 1; i < SLIP_DELAY; i++) begin
        realign_fwd_q[i] <= realign_fwd_q[i-1];
        realign_bwd_q[i] <= realign_bwd_q[i-1];
      end
    end
  end

  assign realign_fwd = realign_fwd_q[SLIP_DELAY-1];
  assign realign_bwd = realign_bwd_q[SLIP_DELAY-1];

  // Taps and tail gain: restart, slip shift, then force
  logic signed [EC_COEF_W-1:0] tap_q[TAPS];
  logic signed [EC_COEF_W-1:0] gain_q;
  logic signed [EC_COEF_W-1:0] tap_kept[TAPS];
  logic signed [EC_COEF_W-1:0] gain_kept;
  logic signed [EC_COEF_W-1:0] tap_next[TAPS];
  logic signed [EC_COEF_W-1:0] gain_next;

  always_comb begin
    for (int k = 0; k < TAPS; k++) tap_kept[k] = restart ? '0 : tap_q[k];
    gain_kept = restart ? '0 : gain_q;

    for (int k = 0; k < TAPS; k++) begin
      if (realign_fwd) tap_next[k] = (k == 0) ? '0 : tap_kept[k-1];
      else if (realign_bwd) tap_next[k] = (k == TAPS - 1) ? gain_kept : tap_kept[k+1];
      else tap_next[k] = tap_kept[k];
    end
    gain_next = gain_kept;

    for (int k = 0; k < TAPS; k++) begin
      if (force_valid && 32'(force_index) == k) tap_next[k] = EC_COEF_W'(force_data);
    end
    if (force_valid && 32'(force_index) == EC_TAIL_INDEX) gain_next = EC_COEF_W'(force_data);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) tap_q[k] <= '0;
      gain_q <= '0;
    end else begin
      for (int k = 0; k < TAPS; k++) tap_q[k] <= tap_next[k];
      gain_q <= gain_next;
    end
  end

  // Cycles in a row without force or restart, the reset cycle counting as one with
  logic [QUIET_W-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n || force_valid || restart) quiet_q <= '0;
    else if (quiet_q != QuietNeeded) quiet_q <= quiet_q + 1'b1;
  end

  // Direct form of sample n = c-1 in cycle c, with the taps of cycle c. The taps and symbols are
  // read from the unit, which lets the solver share them with the chain, and are checked against
  // the model above.
  logic signed [SUM_W-1:0] direct_sum;

  always_comb begin
    direct_sum = SUM_W'(8);
    for (int k = TAPS - 1; k >= 0; k--) begin
      direct_sum += times_symbol(rho(u_ec.coef[k]), u_ec.history_q[k]);
    end
  end

  // Sample n: sum before rounding in cycle n+1, estimate in cycle n+2, when no force or restart
  // came from cycle n-TAPS to cycle n
  logic checked;
  logic checked_q;
  logic signed [SAMPLE_W-1:0] direct_q;

  assign checked = quiet_q == QuietNeeded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      direct_q  <= '0;
    end else begin
      checked_q <= checked;
      direct_q  <= sat_sample_of(direct_sum);
    end
  end

  always_comb begin
    if (started) begin
      if (checked) assert (u_ec.u_chain.output_sum == OUT_SUM_W'(direct_sum));
      if (checked_q) assert (echo.estimate == direct_q);

      for (int k = 0; k < TAPS; k++) begin
        assert (u_ec.coef[k] == tap_q[k]);
        assert (u_ec.history_q[k] == history_q[int'(bulk_q)+k]);
      end
      assert (u_ec.gain == gain_q);
    end
  end

endmodule

// Cycle-level reference model of the echo canceller, written from the unit specification.
// It keeps one accumulator per target sample instead of a register chain: every cycle each tap
// adds its rounded term to the sample it belongs to, a slip moves the accumulators of the samples
// in flight, and the output adds the tail term and the slip correction. It samples the same
// inputs as the design and predicts every output.
module dfy_ec_model
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = EC_TAPS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  sym_t                           tx_symbol,
    input  logic signed [    SAMPLE_W-1:0] residual,
    input  logic                           err_valid,
    input  logic signed [       ERR_W-1:0] err_error,
    input  loop_mode_e                     mode,
    input  logic        [     SHIFT_W-1:0] shift,
    input  logic                           restart,
    input  logic                           freeze,
    input  logic                           force_valid,
    input  logic        [  COEF_IDX_W-1:0] force_index,
    input  logic        [      WORD_W-1:0] force_data,
    input  logic                           snap_req,
    input  logic        [  COEF_IDX_W-1:0] read_index,
    input  logic                           role_master,
    input  logic                           slip_fwd,
    input  logic                           slip_bwd,
    input  logic        [   EC_BULK_W-1:0] bulk_delay,
    input  logic        [   FFE_POS_W-1:0] main_pos,
    input  logic        [     SHIFT_W-1:0] leak_shift,
    input  logic        [            15:0] leak_interval,
    input  logic                           tx_active,
    input  logic        [EC_TAIL_K1_W-1:0] tail_k1,
    input  logic        [EC_TAIL_K2_W-1:0] tail_k2,
    input  logic                           tail_add,
    output logic signed [    SAMPLE_W-1:0] estimate,
    output logic        [      WORD_W-1:0] read_data,
    output logic                           read_known,
    output logic                           sat_event,
    output logic                           tx_illegal,
    output int                             coef_out      [TAPS],
    output longint                         tail_gain,
    output longint                         tail_state,
    output longint                         err_sample,
    output logic                           regressor_miss
);

  localparam int Ring = 512;
  localparam longint Round = 8;
  localparam longint CoefMax = (64'sd1 <<< 23) - 1;
  localparam longint CoefMin = -(64'sd1 <<< 23);
  localparam longint ChainMax = (64'sd1 <<< (EC_CHAIN_W - 1)) - 1;
  localparam longint TermMax = (64'sd1 <<< 25) - 1;
  localparam int RoundShift = 8;
  localparam int RoundedFrac = EC_TAIL_U_FRAC - RoundShift;
  localparam int Extra = EC_TAIL_GAIN_EXTRA;
  localparam longint AccMax = (64'sd1 <<< (EC_COEF_W + Extra - 1)) - 1;
  localparam longint AccMin = -(64'sd1 <<< (EC_COEF_W + Extra - 1));
  localparam longint StepMax = (64'sd1 <<< (EC_COEF_W + Extra)) - 1;
  localparam int StepPoint = EC_COEF_FRAC + Extra - RoundedFrac;
  localparam int SlipDelay = LAT_AFE_NOMINAL + LAT_FE_ECHO - 2;
  localparam int Positions = TAPS + 1;
  localparam int Window = TAPS + 1;
  localparam int BubbleLine = 14;
  localparam int TailLine = 28;
  localparam longint LevelReset = 64'sd1 <<< (SAMPLE_W - 1 + EC_TAIL_LEVEL_SHIFT);
  localparam int ErrorPath = LAT_FE + LAT_FFE_PIPE + LAT_DFE;

  longint cycle;
  int sym[Ring];  // s[t]
  int bulk_sym[Ring];  // b[t]
  longint acc[Ring];  // chain sum of target sample n, in 1/16 SAMPLE
  longint w[TAPS];
  longint g;
  longint gain_acc;  // G, with Extra fraction bits below g
  longint shadow[TAPS+1];
  logic shadow_known;

  // Tap step and the sample of its error
  longint step;
  longint step_sample;
  logic step_valid;
  logic step_train;

  // Tracking window and bubble record
  int track_window[Window];
  logic valid_prev;
  logic bubble_line[BubbleLine];
  logic bubble_q;

  // Tail recursion, product and gain step pipelines
  longint tail_u;
  longint tail_r;
  longint tail_q;
  longint tail_term;
  longint tail_r_line[TailLine+1];
  longint gain_e;
  longint gain_u;
  int gain_shift1;
  int gain_offset1;
  int gain_cap1;
  int gain_floor1;
  longint gain_level;  // mean of the bounded error magnitudes, EC_TAIL_LEVEL_SHIFT fraction bits
  int gain_shift2;
  logic gain_valid1;
  logic gain_valid2;
  logic gain_valid3;
  longint gain_product;
  longint gain_step;

  // Output correction: slip parity, the creation parity of every sample in flight, the two head
  // windows of forward slips, tap 79 before the last forward slip and the new tap 79 of the last
  // backward slip
  logic parity;
  logic forward_last;
  logic made_odd[Ring];
  int head_count;
  longint head_coef;
  int second_count;
  longint second_coef;
  logic jumped;
  longint fore_coef;
  longint back_coef;

  // Cycles since the main-tap position or the bulk delay last changed
  int settled;
  int last_pos;
  int last_bulk;

  // Leakage
  int leak_count;
  int leak_ptr;
  longint leak_amount;
  logic fwd_pipe[SlipDelay];
  logic bwd_pipe[SlipDelay];

  function automatic int idx(input longint t);
    return int'(((t % Ring) + Ring) % Ring);
  endfunction

  function automatic int value_of(input sym_t s);
    case (s)
      SYM_POS: return 1;
      SYM_NEG: return -1;
      default: return 0;
    endcase
  endfunction

  function automatic longint clamp(input longint v, input longint lo, input longint hi);
    return (v > hi) ? hi : (v < lo) ? lo : v;
  endfunction

  // Coefficient as the chain adds it
  function automatic longint rho(input longint v);
    longint r;
    r = (v + (64'sd1 <<< (EC_COEF_FRAC - EC_CHAIN_FRAC - 1))) >>> (EC_COEF_FRAC - EC_CHAIN_FRAC);
    return (r > ChainMax) ? ChainMax : r;
  endfunction

  // One clock of the tail state with the shifted terms rounded toward zero
  function automatic longint tail_next(input longint u, input int k1, input int k2, input logic add,
                                       input int symbol);
    longint magnitude;
    longint d1;
    longint d2;
    if (k1 == 0) return 0;
    magnitude = (u < 0) ? -u : u;
    d1 = (magnitude + (64'sd1 <<< k1) - 1) >>> k1;
    d2 = (k2 > k1) ? (magnitude >>> k2) : 0;
    if (u < 0) begin
      d1 = -d1;
      d2 = -d2;
    end
    return u - d1 + (add ? d2 : -d2) + longint'(symbol) * (64'sd1 <<< EC_TAIL_U_FRAC);
  endfunction

  // v / 2^s rounded to nearest, a tie away from zero, taken on the magnitude
  function automatic longint round_away(input longint v, input int s);
    longint magnitude;
    magnitude = (v < 0) ? -v : v;
    magnitude = (magnitude + (64'sd1 <<< (s - 1))) >>> s;
    return (v < 0) ? -magnitude : magnitude;
  endfunction

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  task automatic clear_all();
    for (int i = 0; i < Ring; i++) begin
      sym[i] = 0;
      bulk_sym[i] = 0;
      acc[i] = Round;
    end
    for (int k = 0; k < TAPS; k++) w[k] = 0;
    g = 0;
    gain_acc = 0;
    step = 0;
    step_sample = 0;
    settled = 0;
    last_pos = -1;
    last_bulk = -1;
    step_valid = 1'b0;
    step_train = 1'b0;
    for (int j = 0; j < Window; j++) track_window[j] = 0;
    valid_prev = 1'b0;
    for (int j = 0; j < BubbleLine; j++) bubble_line[j] = 1'b0;
    bubble_q = 1'b0;
    tail_u = 0;
    tail_r = 0;
    tail_q = 0;
    tail_term = 0;
    for (int j = 0; j <= TailLine; j++) tail_r_line[j] = 0;
    gain_e = 0;
    gain_u = 0;
    gain_shift1 = 0;
    gain_offset1 = 0;
    gain_cap1 = 0;
    gain_floor1 = 0;
    gain_level = LevelReset;
    gain_shift2 = 0;
    gain_valid1 = 1'b0;
    gain_valid2 = 1'b0;
    gain_valid3 = 1'b0;
    gain_product = 0;
    gain_step = 0;
    parity = 1'b0;
    forward_last = 1'b0;
    for (int i = 0; i < Ring; i++) made_odd[i] = 1'b0;
    head_count = 0;
    head_coef = 0;
    second_count = 0;
    second_coef = 0;
    jumped = 1'b0;
    fore_coef = 0;
    back_coef = 0;
    leak_count = 0;
    leak_ptr = 0;
    leak_amount = 0;
    for (int i = 0; i < SlipDelay; i++) begin
      fwd_pipe[i] = 1'b0;
      bwd_pipe[i] = 1'b0;
    end
  endtask

  initial begin
    cycle = 0;
    shadow_known = 1'b0;
    for (int k = 0; k <= TAPS; k++) shadow[k] = 0;
    clear_all();
  end

  always @(posedge clk) begin
    longint sum;
    longint scaled;
    longint correction;
    logic est_sat;
    logic any_sat;
    logic clamped[TAPS];
    logic loaded_clamped[TAPS];
    logic clamped_g;
    logic force_clamped;
    longint force_word;
    logic adapt;
    logic update;
    logic gain_update;
    logic leak_due;
    logic leak_step;
    logic fwd_now;
    logic bwd_now;
    logic tail_on;
    logic bubble;
    logic miss;
    longint next_w[TAPS];
    longint updated[TAPS];
    longint raw_acc;
    longint next_acc;
    longint next_g;
    longint error_value;
    longint read_value;
    longint error_sample;
    longint gain_bound;
    logic read_valid;
    logic train;
    logic track;
    int x;
    int p;
    int k1;
    int next_ptr;
    int length;
    longint whole;

    if (!rst_n) begin
      clear_all();
      estimate <= '0;
      read_data <= '0;
      read_known <= 1'b1;
      sat_event <= 1'b0;
      tx_illegal <= 1'b0;
      err_sample <= -1;
      regressor_miss <= 1'b0;
      for (int k = 0; k < TAPS; k++) coef_out[k] <= 0;
      tail_gain  <= 0;
      tail_state <= 0;
    end else begin
      sym[idx(cycle)] = value_of(tx_symbol);
      p = int'(main_pos);
      k1 = int'(tail_k1);
      tail_on = k1 != 0;
      fwd_now = fwd_pipe[SlipDelay-1];
      bwd_now = bwd_pipe[SlipDelay-1];

      // Each tap adds its rounded term to its target; the last tap opens the target
      x = bulk_sym[idx(cycle)];
      for (int k = TAPS - 1; k >= 0; k--) begin
        longint n;
        n = cycle - 1 + k;
        if (k == TAPS - 1) begin
          acc[idx(n)] = Round;
          made_odd[idx(n)] = parity;
        end
        acc[idx(n)] += rho(w[k]) * x;
      end

      // Output: finished chain sum of sample cycle-1, tail term and slip correction
      correction = 0;
      if (made_odd[idx(cycle-1)] != parity) begin
        // Made one tap away: the old tap 79 at lag 80, or the new tap 79 missing at lag 79
        if (forward_last) begin
          correction = -((head_count > 0) ? head_coef : fore_coef) * bulk_sym[idx(cycle-TAPS)];
        end else begin
          correction = back_coef * bulk_sym[idx(cycle-(TAPS-1))];
        end
      end else if (!forward_last && head_count > 0) begin
        // Made before the head slip and back at that tap: the head term stands for the new tap 79
        correction = (back_coef - head_coef) * bulk_sym[idx(cycle-(TAPS-1))];
      end
      sum = acc[idx(cycle-1)] + tail_term + correction;
      scaled = sum >>> EC_CHAIN_FRAC;
      est_sat = (scaled > 8191) || (scaled < -8192);
      estimate <= SAMPLE_W'(clamp(scaled, -8192, 8191));

      // Slip: move the samples in flight to the new tap frame
      if (fwd_now) begin
        for (longint n = cycle + TAPS - 2; n >= cycle; n--) begin
          acc[idx(n)] = acc[idx(n-1)];
          made_odd[idx(n)] = made_odd[idx(n-1)];
        end
      end else if (bwd_now) begin
        for (longint n = cycle; n <= cycle + TAPS - 3; n++) begin
          acc[idx(n)] = acc[idx(n+1)];
          made_odd[idx(n)] = made_odd[idx(n+1)];
        end
        acc[idx(cycle+TAPS-2)] = Round;
        made_odd[idx(cycle+TAPS-2)] = parity;
      end

      // Adaptation gate and leak step
      adapt = (mode != MODE_HOLD) && !freeze && tx_active;
      update = adapt && step_valid;
      gain_update = adapt && gain_valid3 && tail_on;
      leak_due = leak_count == 0;
      leak_step = adapt && leak_due && (leak_shift != 0);

      // Taps: update or leak, saturate, restart
      if (p != last_pos || int'(bulk_delay) != last_bulk) settled = 0;
      else if (settled < 1000) settled++;
      last_pos = p;
      last_bulk = int'(bulk_delay);
      miss = 1'b0;
      for (int k = 0; k < TAPS; k++) begin
        longint raw;
        raw = w[k];
        if (leak_step && leak_ptr == k) begin
          raw = w[k] - leak_amount;
        end else if (update) begin
          int regressor;
          if (step_train) regressor = bulk_sym[idx(cycle-k-LAT_FE_RESIDUAL)];
          else regressor = track_window[k+int'(bubble_q)];
          raw = w[k] + regressor * step;

          // The tracking window must hold the symbols of the error's own sample
          if (!step_train && settled > 200 && regressor != sym[idx(
                  step_sample-longint'(bulk_delay)-k
              )]) begin
            miss = 1'b1;
          end
        end
        clamped[k] = !restart && (raw > CoefMax || raw < CoefMin);
        updated[k] = restart ? 0 : clamp(raw, CoefMin, CoefMax);
      end

      // Tail gain: the same steps with its own step and position TAPS of the leak
      raw_acc = gain_acc;
      if (leak_step && leak_ptr == TAPS && tail_on)
        raw_acc = gain_acc - leak_amount;
      else if (gain_update) raw_acc = gain_acc + gain_step;
      clamped_g = !restart && (raw_acc > AccMax || raw_acc < AccMin);
      next_acc = restart ? 0 : clamp(raw_acc, AccMin, AccMax);
      next_g = next_acc >>> Extra;

      // Slip shift, then force; only a clamped value that is loaded raises sat_event
      force_word = longint'($signed(force_data));
      force_clamped = force_word > CoefMax || force_word < CoefMin;
      for (int k = 0; k < TAPS; k++) begin
        if (fwd_now) begin
          next_w[k] = (k == 0) ? 0 : updated[k-1];
          loaded_clamped[k] = (k == 0) ? 1'b0 : clamped[k-1];
        end else if (bwd_now) begin
          next_w[k] = (k == TAPS - 1) ? next_g : updated[k+1];
          loaded_clamped[k] = (k == TAPS - 1) ? clamped_g : clamped[k+1];
        end else begin
          next_w[k] = updated[k];
          loaded_clamped[k] = clamped[k];
        end
      end
      if (force_valid && int'(force_index) < TAPS) begin
        next_w[force_index] = clamp(force_word, CoefMin, CoefMax);
        loaded_clamped[force_index] = force_clamped;
      end
      if (force_valid && int'(force_index) == EC_TAIL_INDEX) begin
        next_g = clamp(force_word, CoefMin, CoefMax);
        next_acc = next_g * (64'sd1 <<< Extra);
        clamped_g = force_clamped;
      end
      any_sat = clamped_g;
      for (int k = 0; k < TAPS; k++) if (loaded_clamped[k]) any_sat = 1'b1;

      // Correction state. A forward slip opens the first head window when none is open, and the
      // second one (or renews it) after a force, restart or leak step since the last forward slip.
      // When the first window runs out the second one takes its place.
      if (fwd_now) begin
        if (head_count == 0) begin
          head_count = TAPS - 1;
          head_coef  = rho(w[TAPS-1]);
        end else if (jumped) begin
          second_count = TAPS - 1;
          second_coef  = rho(w[TAPS-1]);
        end
        fore_coef = rho(w[TAPS-1]);
      end else begin
        int down;
        down = bwd_now ? 2 : 1;
        if (head_count - down <= 0) begin
          head_count   = max_int(second_count - down, 0);
          head_coef    = second_coef;
          second_count = 0;
        end else begin
          head_count   = head_count - down;
          second_count = max_int(second_count - down, 0);
        end
        if (bwd_now) back_coef = rho(next_w[TAPS-1]);
      end
      if (fwd_now) jumped = force_valid || restart || leak_step;
      else if (force_valid || restart || leak_step) jumped = 1'b1;
      if (fwd_now || bwd_now) begin
        parity = !parity;
        forward_last = fwd_now;
      end

      // Leak pointer and the amount for the next step, read from this cycle's value
      next_ptr = leak_step ? ((leak_ptr + 1) % Positions) : leak_ptr;
      if (restart) begin
        leak_ptr = 0;
        leak_amount = 0;
        leak_count = 0;
      end else begin
        if (leak_shift == 0 || force_valid || fwd_now || bwd_now) leak_amount = 0;
        else leak_amount = ((next_ptr == TAPS) ? g : w[next_ptr]) >>> int'(leak_shift);
        leak_ptr = next_ptr;
        if (adapt)
          leak_count = !leak_due ? leak_count - 1 : (leak_interval != 0) ? int'(leak_interval) - 1 : 0;
      end

      // Snapshot and readback
      read_valid = shadow_known || (int'(read_index) >= TAPS && int'(read_index) != EC_TAIL_INDEX);
      if (int'(read_index) < TAPS) read_value = shadow[read_index];
      else if (int'(read_index) == EC_TAIL_INDEX) read_value = shadow[TAPS];
      else read_value = 0;
      if (snap_req) begin
        for (int k = 0; k < TAPS; k++) shadow[k] = w[k];
        shadow[TAPS] = g;
        shadow_known = 1'b1;
      end
      read_data  <= WORD_W'(read_value);
      read_known <= read_valid;

      // Gain step pipeline: scale, multiply, then the regressor and error of this cycle
      gain_valid3 = gain_valid2;
      if (gain_shift2 > StepPoint) begin
        gain_step = clamp(round_away(gain_product, gain_shift2 - StepPoint), -StepMax - 1, StepMax);
      end else begin
        gain_step =
            clamp(gain_product * (64'sd1 <<< (StepPoint - gain_shift2)), -StepMax - 1, StepMax);
      end
      gain_valid2 = gain_valid1;
      // Step normalized by the bit length of the regressor's whole symbols, capped by the pole.
      // The offset is that of the cycle that selected the error, not of the present mode.
      whole = ((gain_u < 0) ? -gain_u : gain_u) >>> RoundedFrac;
      length = 0;
      while (whole != 0) begin
        length++;
        whole = whole >>> 1;
      end
      gain_shift2 =
          max_int(gain_shift1 + max_int(2 * length, gain_floor1) - gain_offset1, gain_cap1);
      gain_product = gain_e * gain_u;

      // Error, its sample and the bubble count of this cycle
      train = mode == MODE_TRAIN;
      track = (mode == MODE_TRACK) || (mode == MODE_TRACK_FD);
      bubble = 1'b0;
      if (p >= 1) begin
        bubble = !valid_prev;
        for (int j = 0; j <= p - 2; j++) if (bubble_line[j]) bubble = 1'b1;
      end
      error_value  = train ? longint'(residual) : longint'(err_error);
      error_sample = train ? cycle - LAT_FE_RESIDUAL : cycle - ErrorPath - p - longint'(bubble);
      // Error bound from the level of the errors bounded up to the cycle before last, then the
      // level takes the error bounded in the last cycle
      gain_bound   = gain_level >>> (EC_TAIL_LEVEL_SHIFT - EC_TAIL_CLIP_SHIFT);
      if (gain_bound < longint'(EC_TAIL_CLIP_MIN)) gain_bound = longint'(EC_TAIL_CLIP_MIN);
      if (restart) begin
        gain_level = LevelReset;
      end else if (gain_valid1) begin
        gain_level += (((gain_e < 0) ? -gain_e : gain_e) * (64'sd1 <<< EC_TAIL_LEVEL_SHIFT) -
                       gain_level) >>> EC_TAIL_LEVEL_SHIFT;
      end
      gain_e = clamp(error_value, -gain_bound, gain_bound);
      gain_u = train ? tail_r_line[LAT_FE_RESIDUAL+1] : tail_r_line[ErrorPath+1+p+int'(bubble)];
      gain_shift1 = int'(shift);
      gain_offset1 = train ? int'(EC_TAIL_NORM_TRAIN) : -int'(EC_TAIL_NORM_TRACK);
      gain_cap1 = k1 + EC_TAIL_SHIFT_MARGIN;
      gain_floor1 = max_int(k1 - int'(EC_TAIL_NORM_FLOOR), 0);
      gain_valid1 = train || (track && err_valid);
      err_sample <= (track && err_valid) ? error_sample : -1;

      // Step for the next cycle's tap update
      if (shift == 0) step = error_value * 1024;
      else step = round_away(error_value * 1024, int'(shift));
      step_valid = train || (track && err_valid);
      step_train = train;
      step_sample = error_sample;

      // Bubble record, in the order of the valid errors
      bubble_q = bubble;
      if (err_valid) begin
        for (int j = BubbleLine - 1; j > 0; j--) bubble_line[j] = bubble_line[j-1];
        bubble_line[0] = !valid_prev;
      end
      valid_prev = err_valid;

      // Tracking window from history entry 10 + p
      for (int j = Window - 1; j > 0; j--) track_window[j] = track_window[j-1];
      track_window[0] = bulk_sym[idx(cycle-(ErrorPath-1)-p)];

      // Tail product, rounding and recursion; the delay line keeps R of the last 28 cycles
      tail_term = clamp((tail_q + 512) >>> 10, -TermMax - 1, TermMax);
      tail_q = g * tail_r;
      for (int j = TailLine; j > 1; j--) tail_r_line[j] = tail_r_line[j-1];
      tail_r_line[1] = tail_r;
      tail_r = (tail_u + (64'sd1 <<< (RoundShift - 1))) >>> RoundShift;
      tail_u = tail_next(tail_u, k1, int'(tail_k2), tail_add, bulk_sym[idx(cycle-(TAPS-4))]);

      // Slip delay
      for (int i = SlipDelay - 1; i > 0; i--) begin
        fwd_pipe[i] = fwd_pipe[i-1];
        bwd_pipe[i] = bwd_pipe[i-1];
      end
      fwd_pipe[0] = role_master && slip_fwd && !slip_bwd;
      bwd_pipe[0] = role_master && slip_bwd && !slip_fwd;

      for (int k = 0; k < TAPS; k++) begin
        w[k] = next_w[k];
        coef_out[k] <= int'(next_w[k]);
      end
      g = next_g;
      gain_acc = next_acc;
      tail_gain <= next_g;
      tail_state <= tail_u;
      sat_event <= any_sat || est_sat;
      tx_illegal <= tx_symbol == SYM_ILLEGAL;
      regressor_miss <= miss;

      // The filter sees s[t - bulk] in cycle t + 1
      bulk_sym[idx(cycle+1)] = sym[idx(cycle-longint'(bulk_delay))];
    end
    cycle++;
  end

endmodule

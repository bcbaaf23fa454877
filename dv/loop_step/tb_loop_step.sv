// Loop step scaler unit testbench
module tb_loop_step;
  import dfy_pkg::*;

  localparam int unsigned CONFIGS = 5;
  localparam int unsigned DRIVE_W = 15;
  localparam int unsigned SHIFT_COUNT = 1 << SHIFT_W;
  localparam int unsigned RANDOM_PAIRS = 20000;
  localparam int unsigned SEED = 32'd4611;

  // offset, wander and echo taps, AGC, FFE, DFE, and a narrow one that reaches past its full range
  localparam int unsigned IN_W[CONFIGS] = '{14, 15, 14, 14, 4};
  localparam int unsigned PRE_SHIFT[CONFIGS] = '{10, 11, 13, 6, 2};
  localparam int unsigned MAX_OUT_W = 28;

  // Echo tail gain: a 36-bit gradient and a 6-bit shift, too wide to run through exhaustively
  localparam int unsigned GAIN_IN_W = 36;
  localparam int unsigned GAIN_PRE_SHIFT = 18;
  localparam int unsigned GAIN_SHIFT_W = 6;
  localparam int unsigned GAIN_OUT_W = GAIN_IN_W + GAIN_PRE_SHIFT + 1;
  localparam int unsigned GAIN_VALUES = 4000;

  logic [DRIVE_W-1:0] value_word;
  logic [SHIFT_W-1:0] shift;
  logic signed [MAX_OUT_W-1:0] step[CONFIGS];

  for (genvar i = 0; i < CONFIGS; i++) begin : g_dut
    localparam int unsigned OutW = IN_W[i] + PRE_SHIFT[i] + 1;
    logic signed [OutW-1:0] dut_step;

    dfy_loop_step #(
        .IN_W     (IN_W[i]),
        .PRE_SHIFT(PRE_SHIFT[i])
    ) u_step (
        .value(value_word[IN_W[i]-1:0]),
        .shift(shift),
        .step (dut_step)
    );

    assign step[i] = MAX_OUT_W'(dut_step);
  end

  logic signed [GAIN_IN_W-1:0] gain_value;
  logic [GAIN_SHIFT_W-1:0] gain_shift;
  logic signed [GAIN_OUT_W-1:0] gain_step;

  dfy_loop_step #(
      .IN_W      (GAIN_IN_W),
      .PRE_SHIFT (GAIN_PRE_SHIFT),
      .SHIFT_IN_W(GAIN_SHIFT_W)
  ) u_gain_step (
      .value(gain_value),
      .shift(gain_shift),
      .step (gain_step)
  );

  int unsigned errors = 0;
  string first_error = "";

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 10) $display("ERROR %s", what);
  endtask

  // Input value of configuration i, sign-extended from its own width
  function automatic longint value_of(input int unsigned i, input logic [DRIVE_W-1:0] word);
    longint value;
    value = longint'(word) & ((64'sd1 <<< IN_W[i]) - 1);
    if (value >= (64'sd1 <<< (IN_W[i] - 1))) value -= 64'sd1 <<< IN_W[i];
    return value;
  endfunction

  // Reference in floating point: the magnitude of v 2^(K-s) plus a half, floored, with v's sign
  function automatic longint expected_step(input longint value, input int unsigned pre_shift,
                                           input int unsigned shift_value);
    real magnitude;
    longint rounded;
    magnitude = (value < 0) ? -real'(value) : real'(value);
    magnitude = magnitude * (2.0 ** pre_shift) / (2.0 ** shift_value);
    rounded   = longint'($floor(magnitude + 0.5));
    return (value < 0) ? -rounded : rounded;
  endfunction

  // Integer reference for the wide configuration, where a double no longer holds the half
  function automatic longint expected_gain_step(input longint value,
                                                input int unsigned shift_value);
    longint magnitude;
    magnitude = ((value < 0) ? -value : value) <<< GAIN_PRE_SHIFT;
    if (shift_value > 0) begin
      if (shift_value > 62) return 0;
      magnitude = (magnitude + (64'sd1 <<< (shift_value - 1))) >>> shift_value;
    end
    return (value < 0) ? -magnitude : magnitude;
  endfunction

  // A gradient of about bit_length bits, or one that lands exactly on a tie at shift_value
  function automatic longint gain_value_of(input int unsigned bit_length,
                                           input int unsigned shift_value, input logic tie);
    longint value;
    value = longint'({$urandom(), $urandom()}) & ((64'sd1 <<< bit_length) - 1);
    value = value | (64'sd1 <<< (bit_length - 1));
    if (tie && shift_value > GAIN_PRE_SHIFT) begin
      value = ((value >>> (shift_value - GAIN_PRE_SHIFT)) <<< (shift_value - GAIN_PRE_SHIFT)) |
          (64'sd1 <<< (shift_value - GAIN_PRE_SHIFT - 1));
    end
    if (value >= (64'sd1 <<< (GAIN_IN_W - 1))) value = (64'sd1 <<< (GAIN_IN_W - 1)) - 1;
    return value;
  endfunction

  function automatic logic [DRIVE_W-1:0] word_of(input longint value);
    return DRIVE_W'(value);
  endfunction

  longint sum[CONFIGS];
  longint value;
  longint expected;
  longint magnitude_limit;
  longint pair_value[RANDOM_PAIRS];
  longint pair_step;
  int unsigned ties;
  int unsigned gain_ties;
  longint gain_sum;

  initial begin
    value_word = '0;
    shift = '0;
    gain_value = '0;
    gain_shift = '0;
    ties = 0;
    gain_ties = 0;
    void'($urandom(SEED));

    // Every value at every shift against the reference. The sums run over the symmetric set, every
    // value but the most negative one, so each must come out exactly zero.
    for (int unsigned s = 0; s < SHIFT_COUNT; s++) begin
      shift = SHIFT_W'(s);
      for (int unsigned i = 0; i < CONFIGS; i++) sum[i] = 0;
      for (int unsigned w = 0; w < (1 << DRIVE_W); w++) begin
        value_word = DRIVE_W'(w);
        #1;
        for (int unsigned i = 0; i < CONFIGS; i++) begin
          value = value_of(i, value_word);
          expected = expected_step(value, PRE_SHIFT[i], s);
          if (longint'(step[i]) != expected) begin
            fail($sformatf(
                 "K=%0d value %0d shift %0d: step %0d, expected %0d",
                 PRE_SHIFT[i],
                 value,
                 s,
                 longint'(step[i]),
                 expected
                 ));
          end
          if (s > PRE_SHIFT[i] && value != 0 &&
              ((value < 0 ? -value : value) << PRE_SHIFT[i]) % (64'sd1 << s) == (64'sd1 << (s - 1))) begin
            ties++;
          end
          if (value != -(64'sd1 <<< (IN_W[i] - 1))) sum[i] += longint'(step[i]);
        end
      end
      for (int unsigned i = 0; i < CONFIGS; i++) begin
        if (sum[i] != 0) begin
          fail($sformatf(
               "K=%0d shift %0d: symmetric set gives a step sum of %0d", PRE_SHIFT[i], s, sum[i]));
        end
      end
    end

    // Random zero-mean error of the offset and wander configuration: pairs of +v and -v, the second of
    // each pair at a random later place, with small magnitudes more likely, as a loop error is
    for (int unsigned s = 0; s < SHIFT_COUNT; s++) begin
      shift  = SHIFT_W'(s);
      sum[0] = 0;
      for (int unsigned n = 0; n < RANDOM_PAIRS; n++) begin
        magnitude_limit = 64'sd1 <<< ($urandom() % (IN_W[0] - 1));
        pair_value[n]   = longint'($urandom()) % magnitude_limit;
        if ($urandom() % 2 == 1) pair_value[n] = -pair_value[n];
      end
      for (int unsigned n = 0; n < RANDOM_PAIRS; n++) begin
        value_word = word_of(pair_value[n]);
        #1;
        sum[0] += longint'(step[0]);
        pair_step  = longint'(step[0]);
        value_word = word_of(-pair_value[RANDOM_PAIRS-1-n]);
        #1;
        sum[0] += longint'(step[0]);
        if (pair_step != expected_step(pair_value[n], PRE_SHIFT[0], s)) begin
          fail($sformatf("shift %0d: random value %0d gives %0d", s, pair_value[n], pair_step));
        end
      end
      if (sum[0] != 0)
        fail($sformatf("shift %0d: random zero-mean error gives a step sum of %0d", s, sum[0]));
    end

    // Tail gain configuration: random gradients of every length and exact ties, each with its
    // negative, at every shift
    for (int unsigned s = 0; s < (1 << GAIN_SHIFT_W); s++) begin
      gain_shift = GAIN_SHIFT_W'(s);
      gain_sum   = 0;
      for (int unsigned n = 0; n < GAIN_VALUES; n++) begin
        value = gain_value_of(1 + n % (GAIN_IN_W - 1), s, n % 4 == 0);
        for (int sign = 1; sign >= -1; sign -= 2) begin
          gain_value = GAIN_IN_W'(sign * value);
          #1;
          expected = expected_gain_step(sign * value, s);
          if (longint'(gain_step) != expected) begin
            fail($sformatf(
                 "tail gain value %0d shift %0d: step %0d, expected %0d",
                 sign * value,
                 s,
                 longint'(gain_step),
                 expected
                 ));
          end
          gain_sum += longint'(gain_step);
        end
        if (s > GAIN_PRE_SHIFT && s <= GAIN_IN_W + GAIN_PRE_SHIFT &&
            (value <<< GAIN_PRE_SHIFT) % (64'sd1 <<< s) == (64'sd1 <<< (s - 1))) begin
          gain_ties++;
        end
      end
      if (gain_sum != 0) fail($sformatf("tail gain shift %0d: step sum of %0d", s, gain_sum));
    end

    if (ties == 0) fail("no tie was reached");
    if (gain_ties == 0) fail("no tie of the tail gain configuration was reached");
    $display("loop_step: %0d shifts, %0d configurations, %0d ties checked", SHIFT_COUNT, CONFIGS,
             ties);
    $display("loop_step: tail gain configuration, %0d shifts, %0d ties checked", 1 << GAIN_SHIFT_W,
             gain_ties);
    if (errors == 0) begin
      $display("TEST loop_step PASS");
    end else begin
      $display("TEST loop_step FAIL: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule

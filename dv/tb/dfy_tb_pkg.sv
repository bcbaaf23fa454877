// Testbench helpers shared by the top-level test modules
package dfy_tb_pkg;
  import dfy_pkg::*;

  string test_name = "unnamed";
  int unsigned check_count = 0;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Missed checks on one verdict line, parted by '; ', which is how run_test.py tells them apart
  function automatic string join_checks(input string checks[$]);
    string line = "";
    foreach (checks[i]) line = {line, (i == 0) ? "" : "; ", checks[i]};
    return line;
  endfunction

  task automatic pass();
    $display("TEST %s PASS", test_name);
  endtask

  // Random streams
  // Every stream is its own splitmix64 state, so adding draws to one stream never shifts another.
  // Callers step the state themselves (state = step(state)) because inout arguments of
  // package functions lost their update in Verilator 5.052.
  localparam longint unsigned Gamma = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned step(input longint unsigned state);
    return state + Gamma;
  endfunction

  function automatic longint unsigned scramble(input longint unsigned state);
    longint unsigned z;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic real uniform01(input longint unsigned state);
    longint unsigned bits;
    bits = scramble(state) >> 11;
    return (real'(bits) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller from two consecutive states
  function automatic real gaussian(input longint unsigned state);
    real u1;
    real u2;
    u1 = uniform01(state);
    u2 = uniform01(step(state));
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int ternary(input longint unsigned state);
    longint unsigned bits;
    bits = scramble(state);
    return int'(bits % 3) - 1;
  endfunction

  function automatic sym_t to_sym(input int value);
    if (value > 0) return SYM_POS;
    if (value < 0) return SYM_NEG;
    return SYM_ZERO;
  endfunction

  function automatic int from_sym(input sym_t code);
    case (code)
      SYM_POS: return 1;
      SYM_NEG: return -1;
      default: return 0;
    endcase
  endfunction

  // Register field packing
  function automatic logic [31:0] manual_word(input loop_mode_e modes[NUM_LOOPS],
                                              input int unsigned gear_index);
    logic [31:0] word = '0;
    for (int k = 0; k < NUM_LOOPS; k++) word[2*k+:2] = modes[k];
    word[16+:GEAR_IDX_W] = GEAR_IDX_W'(gear_index);
    return word;
  endfunction

  function automatic logic [31:0] force_pi_word(input bit enable, input int unsigned code);
    logic [31:0] word = '0;
    word[PI_W-1:0] = PI_W'(code);
    word[31] = enable;
    return word;
  endfunction

  function automatic logic [31:0] force_agc_word(input bit enable, input int unsigned gain);
    logic [31:0] word = '0;
    word[AGC_GAIN_W-1:0] = AGC_GAIN_W'(gain);
    word[31] = enable;
    return word;
  endfunction

  function automatic logic [31:0] ffe_cfg_word(input int unsigned main_pos,
                                               input int unsigned main_value);
    logic [31:0] word = '0;
    word[FFE_COEF_W-1:0] = FFE_COEF_W'(main_value);
    word[16+:FFE_POS_W]  = FFE_POS_W'(main_pos);
    return word;
  endfunction

  function automatic logic [31:0] slicer_level_field(input logic [31:0] dfe_cfg,
                                                     input int unsigned level);
    logic [31:0] word = dfe_cfg;
    word[LEVEL_W-1:0] = LEVEL_W'(level);
    return word;
  endfunction

  function automatic logic [31:0] bulk_delay_field(input logic [31:0] ec_cfg,
                                                   input int unsigned bulk);
    logic [31:0] word = ec_cfg;
    word[4:0] = 5'(bulk);
    return word;
  endfunction

  // EC_TAIL word for a coupling corner: 1 - a = 2^-k1 -/+ 2^-k2 closest to 1 - exp(-2 pi f T)
  function automatic logic [31:0] ec_tail_word(input real corner_hz, input real symbol_ns = 15.0);
    real target;
    real best_error;
    real value;
    real error;
    int best_k1;
    int best_k2;
    bit best_add;
    target = 1.0 - $exp(-2.0 * 3.14159265358979 * corner_hz * symbol_ns * 1.0e-9);
    best_error = 1.0e9;
    best_k1 = 1;
    best_k2 = 0;
    best_add = 1'b0;
    for (int k1 = 1; k1 < (1 << EC_TAIL_K1_W); k1++) begin
      for (int k2 = 0; k2 < (1 << EC_TAIL_K2_W); k2++) begin
        if (k2 != 0 && k2 <= k1) continue;
        for (int add = 0; add < 2; add++) begin
          if (k2 == 0 && add == 1) continue;
          value = 2.0 ** (-k1);
          if (k2 != 0) value = (add != 0) ? value - 2.0 ** (-k2) : value + 2.0 ** (-k2);
          error = (value > target ? value - target : target - value) / target;
          if (error < best_error) begin
            best_error = error;
            best_k1 = k1;
            best_k2 = k2;
            best_add = 1'(add);
          end
        end
      end
    end
    return (32'(best_k1) << EC_TAIL_K1_LSB) | (32'(best_k2) << EC_TAIL_K2_LSB) |
        (32'(best_add) << EC_TAIL_ADD);
  endfunction

endpackage

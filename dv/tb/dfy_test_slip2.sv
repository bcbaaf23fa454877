// Master echo estimate across slips that come close together, checked against the direct form

localparam int Slip2History = 256;
localparam int Slip2ChainMax = 131071;
localparam int Slip2EstimateMax = 8191;
localparam int Slip2TailMax = 33554431;
localparam int Slip2Settle = 120;
localparam int Slip2GapMax = 10;
localparam int Slip2Triples = 6;
localparam int Slip2WalkCycles = 1500;
localparam int Slip2WalkGapMax = 24;

typedef enum int {
  SLIP2_TX_SILENT,
  SLIP2_TX_TERNARY,
  SLIP2_TX_BINARY
} slip2_tx_e;

// Transmitter and ADC
// Both ports are forced from here, so the symbols can be +/-1 when a case asks for it and the
// samples stay within +/-slip2_adc_span whatever the line model would give.
slip2_tx_e slip2_tx_mode = SLIP2_TX_SILENT;
int slip2_adc_span = 20;
longint unsigned slip2_tx_state = 0;
longint unsigned slip2_adc_state = 0;
sym_t slip2_tx = SYM_ZERO;
logic [ADC_W-1:0] slip2_adc = '0;

always @(posedge clk) begin
  int value;
  slip2_tx_state = step(slip2_tx_state);
  case (slip2_tx_mode)
    SLIP2_TX_TERNARY: value = ternary(slip2_tx_state);
    SLIP2_TX_BINARY: value = (scramble(slip2_tx_state) & 1) != 0 ? 1 : -1;
    default: value = 0;
  endcase
  slip2_tx <= to_sym(value);
  slip2_adc_state = step(slip2_adc_state);
  slip2_adc <= ADC_W'(int'(scramble(
      slip2_adc_state
  ) % longint'(2 * slip2_adc_span + 1)) - slip2_adc_span);
end

// Model state
bit slip2_running = 1'b0;
bit slip2_direct = 1'b1;
longint slip2_cycle = 0;
int slip2_symbols[Slip2History];
longint slip2_tail[Slip2History];
logic [PI_W-1:0] slip2_code_before = '0;
int slip2_taps[EC_TAPS];
int slip2_gain = 0;
int slip2_bulk = EC_BULK_DEF;
int slip2_k1 = 0;
int slip2_k2 = 0;
bit slip2_add = 1'b0;
longint slip2_shift_samples[$];
int slip2_shift_directions[$];
string slip2_recent[$];
int slip2_forward = 0;
int slip2_backward = 0;

// Coefficient model for the writes and leak steps between slips, followed from the bus
typedef struct {
  longint total;
  longint first;
  longint held;
  longint symbol;
  int moves;
  bit lower;
} slip2_sum_t;

bit slip2_event_running = 1'b0;
int slip2_live[EC_TAPS];
longint slip2_live_acc = 0;
int slip2_shadow[EC_TAPS];
int slip2_shadow_gain = 0;
bit slip2_shadow_valid = 1'b0;
slip2_sum_t slip2_sums[Slip2History];
longint slip2_realign_cycles[$];
int slip2_realign_directions[$];
int slip2_gain_history[Slip2History];
bit slip2_event_history[Slip2History];
int slip2_change_history[Slip2History];
int slip2_reference[Slip2History];
int slip2_bound[Slip2History];
string slip2_writes[$];

// Leak state, and the fields that drive it with the cycle from which a written value holds
int slip2_leak_count = 0;
int slip2_leak_pointer = 0;
int slip2_leak_amount = 0;
longint slip2_leak_steps = 0;
int slip2_leak_shift = 0;
int slip2_leak_interval = 256;
logic [31:0] slip2_leak_word_next = 32'h0100_0000;
longint slip2_leak_word_from = 0;
loop_mode_e slip2_ec_mode = MODE_HOLD;
loop_mode_e slip2_ec_mode_next = MODE_HOLD;
longint slip2_ec_mode_from = 0;
int slip2_gear = 0;
int slip2_gear_next = 0;
longint slip2_gear_from = 0;
int slip2_train_shifts[GEAR_COUNT] = '{7, 9, 11, 13};

// Results of the event checks per phase
longint slip2_event_checked = 0;
longint slip2_event_bounded = 0;
longint slip2_event_off = 0;
longint slip2_event_wrong = 0;
longint slip2_model_wrong = 0;
int slip2_event_largest = 0;
string slip2_event_first = "";
string slip2_model_first = "";

// Results per phase
string slip2_phase = "setup";
longint slip2_checked = 0;
longint slip2_saturated = 0;
longint slip2_wrong = 0;
string slip2_first_wrong = "";
string slip2_failures[$];

function automatic int slip2_uniform(input longint unsigned state, input int span);
  return int'(scramble(state) % longint'(2 * span + 1)) - span;
endfunction

function automatic int slip2_chain_term(input int word);
  int rounded = (word + 32) >>> 6;
  return (rounded > Slip2ChainMax) ? Slip2ChainMax : rounded;
endfunction

function automatic int slip2_symbol_at(input longint index);
  if (index < 0) return 0;
  return slip2_symbols[index%Slip2History];
endfunction

function automatic longint slip2_tail_at(input longint index);
  if (index < 0) return 0;
  return slip2_tail[index%Slip2History];
endfunction

// One step of the tail recursion, with both shifted terms rounded toward zero in total
function automatic longint slip2_tail_next(input longint state, input int symbol);
  longint magnitude;
  longint first;
  longint second;
  longint sign;
  if (slip2_k1 == 0) return 0;
  sign = (state < 0) ? -1 : 1;
  magnitude = (state < 0) ? -state : state;
  first = (magnitude + (64'sd1 <<< slip2_k1) - 1) >>> slip2_k1;
  second = (slip2_k2 > slip2_k1) ? (magnitude >>> slip2_k2) : 0;
  if (!slip2_add) second = -second;
  return state - sign * first + sign * second + 4096 * longint'(symbol);
endfunction

// Tail term of sample n in 1/16 SAMPLE, with the tail gain of cycle n - 1
function automatic longint slip2_tail_term(input longint n, input int gain);
  longint rounded_state;
  longint tail;
  rounded_state = (slip2_tail_at(n - 2) + 128) >>> 8;
  tail = (longint'(gain) * rounded_state + 512) >>> 10;
  if (tail > Slip2TailMax) tail = Slip2TailMax;
  if (tail < -Slip2TailMax - 1) tail = -Slip2TailMax - 1;
  return tail;
endfunction

function automatic int slip2_round_estimate(input longint sum);
  longint rounded = sum >>> 4;
  if (rounded > Slip2EstimateMax) rounded = Slip2EstimateMax;
  if (rounded < -Slip2EstimateMax - 1) rounded = -Slip2EstimateMax - 1;
  return int'(rounded);
endfunction

// Direct form of the sample on adc_data in cycle n, with the taps that hold for that sample
function automatic int slip2_expected(input longint n);
  longint sum = 8;
  for (int k = 0; k < EC_TAPS; k++) begin
    sum += longint'(slip2_chain_term(slip2_taps[k]) * slip2_symbol_at(n - slip2_bulk - k));
  end
  return slip2_round_estimate(sum + slip2_tail_term(n, slip2_gain));
endfunction

function automatic void slip2_shift(input int direction);
  if (direction > 0) begin
    for (int k = EC_TAPS - 1; k > 0; k--) slip2_taps[k] = slip2_taps[k-1];
    slip2_taps[0] = 0;
  end else begin
    for (int k = 0; k < EC_TAPS - 1; k++) slip2_taps[k] = slip2_taps[k+1];
    slip2_taps[EC_TAPS-1] = slip2_gain;
  end
endfunction

function automatic void slip2_note_slip(input string direction);
  slip2_recent.push_back($sformatf("%s slip at cycle %0d", direction, slip2_cycle));
  if (slip2_recent.size() > 3) void'(slip2_recent.pop_front());
endfunction

// Sampled in the middle of each cycle. A slip shown by pi_code in cycle t changes the taps from
// the sample on adc_data in cycle t + LAT_AFE_NOMINAL, and the estimate of sample n is out in
// cycle n + LAT_FE_ECHO.
always @(negedge clk) begin
  longint sample;
  int expected;
  int estimate;
  string recent;

  if (slip2_running && rst_n) begin
    // The tail recursion takes entry 76 of the canceller's history, the symbol of cycle c - 77 - B
    slip2_symbols[slip2_cycle%Slip2History] = from_sym(tx_symbol);
    slip2_tail[(slip2_cycle+1)%Slip2History] =
        slip2_tail_next(slip2_tail_at(slip2_cycle), slip2_symbol_at(slip2_cycle - 77 - slip2_bulk));

    if (slip2_code_before == PI_W'(PI_STEPS - 1) && pi_code == '0) begin
      slip2_shift_samples.push_back(slip2_cycle + LAT_AFE_NOMINAL);
      slip2_shift_directions.push_back(1);
      slip2_forward++;
      slip2_note_slip("forward");
    end
    if (slip2_code_before == '0 && pi_code == PI_W'(PI_STEPS - 1)) begin
      slip2_shift_samples.push_back(slip2_cycle + LAT_AFE_NOMINAL);
      slip2_shift_directions.push_back(-1);
      slip2_backward++;
      slip2_note_slip("backward");
    end
    if (slip2_event_running) slip2_event_step();
    slip2_code_before = pi_code;

    sample = slip2_cycle - LAT_FE_ECHO;
    while (slip2_shift_samples.size() > 0 && slip2_shift_samples[0] <= sample) begin
      void'(slip2_shift_samples.pop_front());
      slip2_shift(slip2_shift_directions.pop_front());
    end
    if (sample >= 0) begin
      expected = slip2_expected(sample);
      estimate = int'($signed(u_dut.echo_bus.estimate));
      if (slip2_direct) begin
        slip2_checked++;
        if (expected == Slip2EstimateMax || expected == -Slip2EstimateMax - 1) slip2_saturated++;
        if (estimate != expected) begin
          slip2_wrong++;
          if (slip2_first_wrong.len() == 0) begin
            recent = "";
            foreach (slip2_recent[i]) recent = {recent, (i > 0) ? ", " : "", slip2_recent[i]};
            slip2_first_wrong = $sformatf("cycle %0d: estimate %0d, expected %0d (%s)", slip2_cycle,
                                          estimate, expected, recent);
          end
        end
      end
      if (slip2_event_running) slip2_event_check(sample, estimate, expected);
    end
    slip2_cycle++;
  end
end

// Reset, manual mode with every loop held, both ports forced
task automatic slip2_prepare(input int start_code);
  loop_mode_e modes[NUM_LOOPS];

  role_master = 1'b1;
  u_phy.free_run(1'b0, 1'b0);
  slip2_tx_state  = 64'h5A17_0000_0000_0000 ^ longint'(seed);
  slip2_adc_state = 64'hADC0_0000_0000_0000 ^ longint'(seed);
  slip2_tx_mode   = SLIP2_TX_SILENT;
  force tx_symbol = slip2_tx;
  force adc_data = slip2_adc;
  apply_reset();

  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));

  // Walk to the start code before the taps are loaded, since a walk from 0 may cross the wrap
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, start_code));
  wait_code(start_code);
endtask

// Taps, tail gain and pole, then the model, all while the transmitter is still silent
task automatic slip2_load(input int taps[EC_TAPS], input int gain, input logic [31:0] tail_word);
  apb_write(REG_EC_TAIL, tail_word);
  for (int k = 0; k < EC_TAPS; k++) apb_write(REG_EC_COEF_BASE + 12'(4 * k), 32'(taps[k]));
  apb_write(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), 32'(gain));

  foreach (taps[k]) slip2_taps[k] = taps[k];
  slip2_gain = gain;
  slip2_k1   = int'(tail_word[EC_TAIL_K1_LSB+:EC_TAIL_K1_W]);
  slip2_k2   = int'(tail_word[EC_TAIL_K2_LSB+:EC_TAIL_K2_W]);
  slip2_add  = tail_word[EC_TAIL_ADD];
  slip2_bulk = EC_BULK_DEF;

  // The symbol history and the tail state are all zero after this much silence
  wait_cycles(2 * EC_TAPS);
  foreach (slip2_symbols[i]) slip2_symbols[i] = 0;
  foreach (slip2_tail[i]) slip2_tail[i] = 0;
  slip2_cycle = 0;
  slip2_code_before = pi_code;
  slip2_shift_samples.delete();
  slip2_shift_directions.delete();
  slip2_recent.delete();
  slip2_running = 1'b1;
endtask

task automatic slip2_start_phase(input string name);
  slip2_phase = name;
  slip2_checked = 0;
  slip2_saturated = 0;
  slip2_wrong = 0;
  slip2_first_wrong = "";
endtask

task automatic slip2_end_phase();
  string line;
  line = $sformatf(
      "%0d of %0d estimates wrong (%0d saturated), %0d forward and %0d backward slips so far",
      slip2_wrong,
      slip2_checked,
      slip2_saturated,
      slip2_forward,
      slip2_backward
  );
  if (slip2_wrong != 0) begin
    line = {line, ", first at ", slip2_first_wrong};
    slip2_failures.push_back($sformatf("%s: %s", slip2_phase, line));
  end
  $display("%s: %s: %s", test_name, slip2_phase, line);
endtask

// Taps against the model after every shift, through a snapshot
task automatic slip2_check_taps();
  logic [31:0] expected[EC_TAPS];
  int wrong;
  string first;
  for (int k = 0; k < EC_TAPS; k++) expected[k] = 32'(slip2_taps[k]);
  echo_snapshot_compare(expected, wrong, first);
  if (wrong != 0)
    slip2_failures.push_back($sformatf("%0d taps differ from the shifted model, %s", wrong, first));
endtask

// Slip counts to the record, and the first failed check with the count of the others
task automatic slip2_report();
  string more = "";
  u_recorder.note("slips_forward", $sformatf("%0d", slip2_forward));
  u_recorder.note("slips_backward", $sformatf("%0d", slip2_backward));
  if (slip2_failures.size() > 1)
    more = $sformatf(" (%0d more checks failed)", slip2_failures.size() - 1);
  if (slip2_failures.size() != 0) fail({slip2_failures[0], more});
endtask

task automatic slip2_finish();
  slip2_running = 1'b0;
  slip2_check_taps();
  slip2_report();
endtask

// Walk to a code and stay there long enough for every correction window to close
task automatic slip2_walk(input int code);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, code));
  wait_code(code);
  wait_cycles(Slip2Settle);
endtask

// Two slips in one direction with one the other way between them, from code 1 (backward first)
// or code 126 (forward first). The write of the middle slip starts gap cycles after the first
// slip, and the third is written back to back with it.
task automatic slip2_triple(input int direction, input int gap);
  int outer = (direction < 0) ? PI_STEPS - 1 : 0;
  int inner = (direction < 0) ? 0 : PI_STEPS - 1;
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, outer));
  wait_code(outer);
  wait_cycles(gap);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, inner));
  apb.back_to_back();
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, outer));
  wait_code(outer);
  wait_cycles(Slip2Settle);
endtask

// Random taps within +/-3,000 and tail gain within +/-2,000,000
task automatic slip2_draw_coefs(ref longint unsigned state, output int taps[EC_TAPS], output int gain);
  foreach (taps[k]) begin
    state   = step(state);
    taps[k] = slip2_uniform(state, 3000);
  end
  state = step(state);
  gain  = slip2_uniform(state, 2000000);
endtask

// Random targets within a few codes of the wrap at random intervals, then a rest off the wrap
task automatic slip2_random_walk(input longint unsigned start_state, input longint cycles);
  longint unsigned state = start_state;
  longint stop = slip2_cycle + cycles;
  int target;
  while (slip2_cycle < stop) begin
    state  = step(state);
    target = (slip2_uniform(state, 4) + PI_STEPS) % PI_STEPS;
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, target));
    state = step(state);
    wait_cycles(longint'(scramble(state) % (Slip2WalkGapMax + 1)));
  end
  slip2_walk(4);
endtask

// Random taps and tail, then single slips, close triples both ways and random walks over the wrap
task automatic test_slip2_pairs();
  int taps[EC_TAPS];
  int gain;
  logic [31:0] tail_word;
  int k1;
  int k2;
  longint unsigned state = 64'h7A95_0000_0000_0000 ^ longint'(seed);

  slip2_prepare(1);
  slip2_draw_coefs(state, taps, gain);

  // The pole stays at 0.75 or below, so that the tail term rarely saturates the estimate
  k1 = int'(seed % 3);
  state = step(state);
  k2 = (k1 == 0 || scramble(state) % 2 == 0) ? 0 : k1 + 1 + int'(scramble(step(state)) % 3);
  tail_word = (32'(k1) << EC_TAIL_K1_LSB) | (32'(k2) << EC_TAIL_K2_LSB);
  $display("%s: K1 %0d, K2 %0d, tail gain %0d", test_name, k1, k2, gain);
  u_recorder.note("ec_tail_word", $sformatf("0x%05h", tail_word));
  u_recorder.note("tail_gain", $sformatf("%0d", gain));

  slip2_load(taps, gain, tail_word);
  slip2_tx_mode = SLIP2_TX_TERNARY;
  wait_cycles(Slip2Settle);

  slip2_start_phase("single slips");
  slip2_walk(PI_STEPS - 1);
  slip2_walk(1);
  slip2_end_phase();

  slip2_start_phase("backward, forward, backward");
  repeat (Slip2Triples) begin
    state = step(state);
    slip2_triple(-1, int'(scramble(state) % (Slip2GapMax + 1)));
    slip2_walk(1);
  end
  slip2_end_phase();

  slip2_start_phase("forward, backward, forward");
  slip2_walk(PI_STEPS - 2);
  repeat (Slip2Triples) begin
    state = step(state);
    slip2_triple(1, int'(scramble(state) % (Slip2GapMax + 1)));
    slip2_walk(PI_STEPS - 2);
  end
  slip2_end_phase();

  slip2_start_phase("random walks across the wrap");
  state = step(state);
  slip2_random_walk(scramble(state), Slip2WalkCycles);
  slip2_end_phase();

  slip2_finish();
endtask

// Echo taps 78 and 79 at full scale, +/-1 symbols and one forward slip: the partial sums reach
// their largest legal values at the realignment
task automatic test_slip2_bound();
  int taps[EC_TAPS];
  longint unsigned state = 64'hB0D0_0000_0000_0000 ^ longint'(seed);

  slip2_prepare(PI_STEPS - 2);
  foreach (taps[k]) begin
    state   = step(state);
    taps[k] = slip2_uniform(state, 200);
  end
  taps[EC_TAPS-2] = 32'h007F_FFFF;
  taps[EC_TAPS-1] = 32'h007F_FFFF;
  slip2_load(taps, 0, '0);
  slip2_tx_mode = SLIP2_TX_BINARY;
  wait_cycles(Slip2Settle);

  slip2_start_phase("forward slip with taps 78 and 79 at full scale");
  slip2_walk(0);
  wait_cycles(Slip2Settle);
  slip2_end_phase();

  slip2_finish();
endtask

// Close slips around coefficient writes and leak steps

localparam int Slip2EventWindow = 160;
localparam int Slip2EventQuiet = 80;
localparam int Slip2EventGapMax = 8;
localparam int Slip2EventRestMax = 160;
localparam int Slip2HeldTriples = 48;
localparam int Slip2ChangeTriples = 30;
localparam int Slip2LeakTriples = 48;
localparam int Slip2LmsZeroShift = 25;
localparam int Slip2LeakPositions = EC_TAPS + 1;
localparam int Slip2CoefMax = 8388607;
localparam longint Slip2AccMax = 64'sd34359738367;

function automatic int slip2_slot(input longint n);
  return int'(((n % Slip2History) + Slip2History) % Slip2History);
endfunction

function automatic int slip2_clamp_coef(input longint value);
  if (value > Slip2CoefMax) return Slip2CoefMax;
  if (value < -Slip2CoefMax - 1) return -Slip2CoefMax - 1;
  return int'(value);
endfunction

function automatic longint slip2_clamp_acc(input longint value);
  if (value > Slip2AccMax) return Slip2AccMax;
  if (value < -Slip2AccMax - 1) return -Slip2AccMax - 1;
  return value;
endfunction

function automatic int slip2_abs(input int value);
  return (value < 0) ? -value : value;
endfunction

function automatic int slip2_live_gain();
  return int'(slip2_live_acc >>> 12);
endfunction

// Coefficients at the next edge: leak step, slip shift, then force
function automatic void slip2_bank_next(input int taps[EC_TAPS], input longint acc, input bit leak,
                                        input int direction, input bit force_on,
                                        input int force_index, input logic [31:0] force_data,
                                        output int next_taps[EC_TAPS], output longint next_acc);
  int held[EC_TAPS];
  held = taps;
  next_acc = acc;
  if (leak && slip2_leak_pointer < EC_TAPS)
    held[slip2_leak_pointer] = slip2_clamp_coef(longint'(held[slip2_leak_pointer]) - slip2_leak_amount);
  if (leak && slip2_leak_pointer == EC_TAPS && slip2_k1 != 0)
    next_acc = slip2_clamp_acc(next_acc - slip2_leak_amount);

  next_taps = held;
  if (direction > 0) begin
    for (int k = EC_TAPS - 1; k > 0; k--) next_taps[k] = held[k-1];
    next_taps[0] = 0;
  end else if (direction < 0) begin
    for (int k = 0; k < EC_TAPS - 1; k++) next_taps[k] = held[k+1];
    next_taps[EC_TAPS-1] = int'(next_acc >>> 12);
  end

  if (force_on && force_index < EC_TAPS)
    next_taps[force_index] = slip2_clamp_coef(longint'($signed(force_data)));
  if (force_on && force_index == EC_TAIL_INDEX)
    next_acc = 4096 * longint'(slip2_clamp_coef(longint'($signed(force_data))));
endfunction

// A sum that a realignment moves away from sample m. Its first move fixes the frame it was made in
// and the symbol at lag 79 of the lower frame, which is the one the slips leave wrong.
function automatic void slip2_move_sum(input int slot, input longint m, input int direction);
  if (slip2_sums[slot].moves == 0) begin
    slip2_sums[slot].lower = (direction > 0);
    slip2_sums[slot].symbol = m - slip2_bulk - ((direction > 0) ? EC_TAPS - 1 : EC_TAPS);
    slip2_sums[slot].held = (direction > 0) ? slip2_sums[slot].first : 0;
  end
  slip2_sums[slot].moves++;
endfunction

function automatic void slip2_note_write(input string what);
  slip2_writes.push_back(what);
  if (slip2_writes.size() > 3) void'(slip2_writes.pop_front());
endfunction

// One cycle c of the model: the requests on the bus, the terms that the chain adds in c, the
// reference of sample c - 1, the realignment and the coefficients of cycle c + 1. The reference is
// the transposed filter with every term as it was added, except on the symbol that slips leave
// wrong: a sum that moved takes tap 79 of the present frame there if it leaves in the lower frame
// and nothing if it leaves in the upper one.
task automatic slip2_event_step();
  longint c = slip2_cycle;
  longint n = c - 1;
  int direction = 0;
  bit force_on = 1'b0;
  int force_index = 0;
  logic [31:0] force_data = '0;
  bit active = 1'b0;
  bit adapt;
  bit leak;
  bit quiet = 1'b1;
  int change = 0;
  int symbol;
  int pointer_next;
  longint term;
  longint total;
  slip2_sum_t sum;
  int next_taps[EC_TAPS];
  int plain_taps[EC_TAPS];
  longint next_acc;
  longint plain_acc;

  // Fields written earlier
  if (c >= slip2_leak_word_from) begin
    slip2_leak_shift = int'(slip2_leak_word_next[LEAK_SHIFT_LSB+:5]);
    slip2_leak_interval = int'(slip2_leak_word_next[LEAK_INTERVAL_LSB+:LEAK_INTERVAL_W]);
  end
  if (c >= slip2_ec_mode_from) slip2_ec_mode = slip2_ec_mode_next;
  if (c >= slip2_gear_from) slip2_gear = slip2_gear_next;

  // Slips shown by pi_code in cycle t realign in cycle t + LAT_AFE_NOMINAL
  if (slip2_code_before == PI_W'(PI_STEPS - 1) && pi_code == '0) begin
    slip2_realign_cycles.push_back(c + LAT_AFE_NOMINAL);
    slip2_realign_directions.push_back(1);
  end
  if (slip2_code_before == '0 && pi_code == PI_W'(PI_STEPS - 1)) begin
    slip2_realign_cycles.push_back(c + LAT_AFE_NOMINAL);
    slip2_realign_directions.push_back(-1);
  end
  if (slip2_realign_cycles.size() > 0 && slip2_realign_cycles[0] == c) begin
    void'(slip2_realign_cycles.pop_front());
    direction = slip2_realign_directions.pop_front();
  end

  // Write in its access phase
  if (psel && penable && pwrite && pready && !pslverr) begin
    if (paddr >= REG_EC_COEF_BASE && paddr < REG_EC_COEF_BASE + APB_ADDR_W'(4 * EC_COEF_WINDOW)) begin
      force_on = 1'b1;
      force_index = int'((paddr - REG_EC_COEF_BASE) >> 2);
      force_data = pwdata;
      slip2_note_write($sformatf("EC_COEF[%0d] = %0d in cycle %0d", force_index, $signed(pwdata), c));
    end
    if (paddr == REG_EC_LEAK) begin
      slip2_leak_word_next = pwdata;
      slip2_leak_word_from = c + 1;
    end
    if (paddr == REG_MANUAL_MODE) begin
      slip2_ec_mode_next = loop_mode_e'(pwdata[2*LOOP_EC+:2]);
      slip2_ec_mode_from = c + 2;
      slip2_gear_next = int'(pwdata[16+:GEAR_IDX_W]);
      slip2_gear_from = c + 1;
    end
    if (paddr >= REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * SCHED_EC_TRAIN) &&
        paddr < REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * SCHED_EC_TRAIN + 4 * GEAR_COUNT))
      slip2_train_shifts[(paddr-REG_GEAR_BASE-APB_ADDR_W'(GEAR_SCHED_STRIDE*SCHED_EC_TRAIN))>>2] =
          int'(pwdata[4:0]);
    if (paddr == REG_CMD && pwdata[CMD_SNAPSHOT]) begin
      slip2_shadow = slip2_live;
      slip2_shadow_gain = slip2_live_gain();
      slip2_shadow_valid = 1'b1;
    end
    if ((paddr == REG_CMD && pwdata[CMD_RETRAIN]) || paddr == REG_CTRL || paddr == REG_FREEZE ||
        paddr == REG_EC_CFG || paddr == REG_EC_TAIL)
      fail($sformatf("write to 0x%03h while the echo model runs, which it does not follow", paddr));
  end

  // Adaptation and leak step of this cycle
  for (int i = 1; i <= 32; i++) if (slip2_symbol_at(c - i) != 0) active = 1'b1;
  adapt = (slip2_ec_mode != MODE_HOLD) && active;
  if (adapt && (slip2_ec_mode != MODE_TRAIN || slip2_train_shifts[slip2_gear] < Slip2LmsZeroShift))
    fail("the echo loop adapts with a nonzero step, which the echo model does not follow");
  leak = adapt && slip2_leak_count == 0 && slip2_leak_shift != 0;

  // Terms of this cycle, the newest sum starting with its tap 79
  symbol = slip2_symbol_at(c - 1 - slip2_bulk);
  for (int k = 0; k < EC_TAPS - 1; k++)
    slip2_sums[slip2_slot(c-1+k)].total += longint'(slip2_chain_term(slip2_live[k]) * symbol);
  term = longint'(slip2_chain_term(slip2_live[EC_TAPS-1]) * symbol);
  sum.total = term;
  sum.first = term;
  sum.held = 0;
  sum.symbol = 0;
  sum.moves = 0;
  sum.lower = 1'b0;
  slip2_sums[slip2_slot(c+EC_TAPS-2)] = sum;

  // Reference of sample n and its bound
  sum = slip2_sums[slip2_slot(n)];
  total = sum.total;
  if (sum.moves != 0) begin
    total -= sum.held;
    if (sum.lower != (sum.moves % 2 == 1))
      total += longint'(slip2_chain_term(slip2_live[EC_TAPS-1]) * slip2_symbol_at(sum.symbol));
  end
  for (longint i = n - Slip2EventWindow; i <= n; i++) begin
    if (i < 0) continue;
    if (i >= n - Slip2EventQuiet && slip2_event_history[slip2_slot(i)]) quiet = 1'b0;
    change += slip2_change_history[slip2_slot(i)];
  end
  slip2_reference[slip2_slot(n)] = slip2_round_estimate(
      8 + total + slip2_tail_term(n, slip2_gain_history[slip2_slot(n-1)]));
  slip2_bound[slip2_slot(n)] = quiet ? 0 : (change + 15) / 16;

  // Realignment at the edge that ends this cycle
  if (direction > 0) begin
    for (longint m = c + EC_TAPS - 3; m >= c - 1; m--) begin
      slip2_sums[slip2_slot(m+1)] = slip2_sums[slip2_slot(m)];
      slip2_move_sum(slip2_slot(m + 1), m, direction);
    end
  end
  if (direction < 0) begin
    for (longint m = c + 1; m <= c + EC_TAPS - 2; m++) begin
      slip2_sums[slip2_slot(m-1)] = slip2_sums[slip2_slot(m)];
      slip2_move_sum(slip2_slot(m - 1), m, direction);
    end
    sum.total = 0;
    sum.first = 0;
    sum.held = 0;
    sum.symbol = c - 1 - slip2_bulk;
    sum.moves = 1;
    sum.lower = 1'b0;
    slip2_sums[slip2_slot(c+EC_TAPS-2)] = sum;
  end

  // Coefficients of the next cycle, and what the event of this cycle changed at tap 79 and in g
  slip2_bank_next(slip2_live, slip2_live_acc, leak, direction, force_on, force_index, force_data,
                  next_taps, next_acc);
  if (leak || force_on) begin
    slip2_bank_next(slip2_live, slip2_live_acc, 1'b0, direction, 1'b0, 0, '0, plain_taps, plain_acc);
    change = slip2_abs(
        slip2_chain_term(next_taps[EC_TAPS-1]) - slip2_chain_term(plain_taps[EC_TAPS-1])) + slip2_abs(
        slip2_chain_term(int'(next_acc >>> 12)) - slip2_chain_term(int'(plain_acc >>> 12)));
  end else begin
    change = 0;
  end
  slip2_event_history[slip2_slot(c)] = leak || force_on;
  slip2_change_history[slip2_slot(c)] = change;
  slip2_gain_history[slip2_slot(c)] = slip2_live_gain();
  if (leak) slip2_leak_steps++;

  // Leak state, with the amount read a cycle ahead
  pointer_next = (slip2_leak_pointer + (leak ? 1 : 0)) % Slip2LeakPositions;
  if (adapt) slip2_leak_count = (slip2_leak_count != 0) ? slip2_leak_count - 1 :
      (slip2_leak_interval > 1) ? slip2_leak_interval - 1 : 0;
  if (slip2_leak_shift == 0 || force_on || direction != 0) slip2_leak_amount = 0;
  else if (pointer_next < EC_TAPS) slip2_leak_amount = slip2_live[pointer_next] >>> slip2_leak_shift;
  else slip2_leak_amount = slip2_live_gain() >>> slip2_leak_shift;
  slip2_leak_pointer = pointer_next;

  slip2_live = next_taps;
  slip2_live_acc = next_acc;
endtask

function automatic string slip2_event_context();
  string text = "";
  foreach (slip2_recent[i]) text = {text, (i > 0) ? ", " : "", slip2_recent[i]};
  foreach (slip2_writes[i]) text = {text, ", ", slip2_writes[i]};
  return text;
endfunction

function automatic void slip2_event_check(input longint sample, input int estimate, input int expected);
  int reference = slip2_reference[slip2_slot(sample)];
  int bound = slip2_bound[slip2_slot(sample)];
  int deviation = slip2_abs(estimate - reference);

  slip2_event_checked++;
  if (bound > 0) slip2_event_bounded++;
  if (deviation > 0) slip2_event_off++;
  if (deviation > slip2_event_largest) slip2_event_largest = deviation;
  if (deviation > bound) begin
    slip2_event_wrong++;
    if (slip2_event_first.len() == 0)
      slip2_event_first = $sformatf("cycle %0d: estimate %0d, expected %0d within %0d (%s)", slip2_cycle,
                                    estimate, reference, bound, slip2_event_context());
  end

  // The two models must agree wherever the direct form holds
  if (slip2_direct && reference != expected) begin
    slip2_model_wrong++;
    if (slip2_model_first.len() == 0)
      slip2_model_first = $sformatf("cycle %0d: transposed model %0d, direct form %0d", slip2_cycle,
                                    reference, expected);
  end
endfunction

task automatic slip2_event_load(input int taps[EC_TAPS], input int gain, input logic [31:0] tail_word);
  slip2_sum_t empty;
  slip2_load(taps, gain, tail_word);

  slip2_live = taps;
  slip2_live_acc = 4096 * longint'(gain);
  empty.total = 0;
  empty.first = 0;
  empty.held = 0;
  empty.symbol = 0;
  empty.moves = 0;
  empty.lower = 1'b0;
  foreach (slip2_sums[i]) slip2_sums[i] = empty;
  foreach (slip2_gain_history[i]) slip2_gain_history[i] = gain;
  foreach (slip2_event_history[i]) slip2_event_history[i] = 1'b0;
  foreach (slip2_change_history[i]) slip2_change_history[i] = 0;
  slip2_realign_cycles.delete();
  slip2_realign_directions.delete();
  slip2_writes.delete();

  // A soft reset cleared the leak state, and the echo loop has held since
  slip2_leak_count = 0;
  slip2_leak_pointer = 0;
  slip2_leak_amount = 0;
  slip2_leak_steps = 0;
  slip2_direct = 1'b1;
  slip2_event_running = 1'b1;
endtask

task automatic slip2_event_start(input string name);
  slip2_start_phase(name);
  slip2_event_checked = 0;
  slip2_event_bounded = 0;
  slip2_event_off = 0;
  slip2_event_wrong = 0;
  slip2_model_wrong = 0;
  slip2_event_largest = 0;
  slip2_event_first = "";
  slip2_model_first = "";
endtask

task automatic slip2_event_end();
  string line;
  line = $sformatf(
      "%0d estimates, %0d with a nonzero bound, %0d off by up to %0d, %0d beyond the bound",
      slip2_event_checked,
      slip2_event_bounded,
      slip2_event_off,
      slip2_event_largest,
      slip2_event_wrong
  );
  if (slip2_checked != 0)
    line = {line, $sformatf(", %0d of %0d differ from the direct form", slip2_wrong, slip2_checked)};
  line = {line, $sformatf(", %0d forward and %0d backward slips, %0d leak steps so far", slip2_forward,
                          slip2_backward, slip2_leak_steps)};
  $display("%s: %s: %s", test_name, slip2_phase, line);

  if (slip2_wrong != 0)
    slip2_failures.push_back($sformatf("%s: %0d estimates differ from the direct form, first at %s",
                                       slip2_phase, slip2_wrong, slip2_first_wrong));
  if (slip2_event_wrong != 0)
    slip2_failures.push_back($sformatf("%s: %0d estimates beyond the bound, first at %s", slip2_phase,
                                       slip2_event_wrong, slip2_event_first));
  if (slip2_model_wrong != 0)
    slip2_failures.push_back($sformatf(
                             "%s: testbench fault, %0d references differ from the direct form, first at %s",
                             slip2_phase,
                             slip2_model_wrong,
                             slip2_model_first
                             ));
endtask

// Every tap and g through a snapshot, against the model's copy from the cycle of the request
task automatic slip2_event_compare(input string when);
  logic [31:0] word;
  int index;
  int expected;
  int wrong = 0;
  string first = "";
  slip2_shadow_valid = 1'b0;
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  if (!slip2_shadow_valid) fail("the echo model missed the snapshot request");
  for (int k = 0; k <= EC_TAPS; k++) begin
    index = (k == EC_TAPS) ? EC_TAIL_INDEX : k;
    expected = (k == EC_TAPS) ? slip2_shadow_gain : slip2_shadow[k];
    apb_read(REG_EC_COEF_BASE + APB_ADDR_W'(4 * index), word);
    if ($signed(word) != expected) begin
      if (wrong == 0)
        first = $sformatf("EC_COEF[%0d] reads %0d, expected %0d", index, $signed(word), expected);
      wrong++;
    end
  end
  if (wrong != 0)
    slip2_failures.push_back($sformatf("snapshot %s: %0d coefficients differ from the model, %s", when,
                                       wrong, first));
endtask

task automatic slip2_event_finish();
  slip2_running = 1'b0;
  slip2_event_running = 1'b0;
  u_recorder.note("leak_steps", $sformatf("%0d", slip2_leak_steps));
  slip2_report();
endtask

// Idle cycles between the end of one write and the setup phase of the next
task automatic slip2_gap(input int gap);
  if (gap == 0) apb.back_to_back();
  else wait_cycles(gap - 1);
endtask

// A write to the echo window. With keep set it carries the value that the coefficient will hold at
// the edge of the write, after the slip shifts up to that edge, and otherwise a value that differs.
task automatic slip2_coef_write(input int index, input bit keep, input int value);
  int held[EC_TAPS];
  int shifted[EC_TAPS];
  int now;

  if (!apb.chain_next) @(posedge clk);
  if (slip2_ec_mode != MODE_HOLD || slip2_ec_mode_next != MODE_HOLD)
    fail("a held value is not known ahead while the echo loop adapts");

  // Setup phase in this cycle, so the write acts at the end of the next one
  held = slip2_live;
  foreach (slip2_realign_cycles[i]) begin
    if (slip2_realign_cycles[i] > slip2_cycle + 1) break;
    shifted = held;
    if (slip2_realign_directions[i] > 0) begin
      for (int k = EC_TAPS - 1; k > 0; k--) shifted[k] = held[k-1];
      shifted[0] = 0;
    end else begin
      for (int k = 0; k < EC_TAPS - 1; k++) shifted[k] = held[k+1];
      shifted[EC_TAPS-1] = slip2_live_gain();
    end
    held = shifted;
  end
  now = (index == EC_TAIL_INDEX) ? slip2_live_gain() : held[index];
  if (keep) value = now;
  else if (value == now) value++;

  apb.back_to_back();
  apb_write(REG_EC_COEF_BASE + APB_ADDR_W'(4 * index), 32'(value));
endtask

// Forward, backward and forward slips from code 127 (direction 1), or the mirror from code 0, with
// a write to the echo window between the second and the third slip when index is not negative
task automatic slip2_event_triple(input int direction, input int gaps[3], input int index,
                                  input bit keep, input int value);
  int outer = (direction > 0) ? 0 : PI_STEPS - 1;
  int inner = (direction > 0) ? PI_STEPS - 1 : 0;
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, outer));
  slip2_gap(gaps[0]);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, inner));
  if (index >= 0) begin
    slip2_gap(gaps[1]);
    slip2_coef_write(index, keep, value);
  end
  slip2_gap(gaps[2]);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, outer));
  wait_code(outer);
endtask

// Walk between codes 0 and 127 the long way, so that no slip happens
task automatic slip2_event_walk(input int target);
  int codes[3] = '{40, 80, PI_STEPS - 1};
  if (target == 0) codes = '{80, 40, 0};
  foreach (codes[i]) begin
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, codes[i]));
    wait_code(codes[i]);
  end
endtask

// One triple with random gaps and a random rest after it, three in four of them forward first. A
// triple that starts where the last one ended is reached by a walk without slips. A forward triple
// after a forward one then starts with a tap 79 other than g, which a backward slip would bring in.
typedef enum int {
  SLIP2_WRITE_NONE,
  SLIP2_WRITE_HELD,
  SLIP2_WRITE_CHANGE
} slip2_write_e;

task automatic slip2_event_round(input longint unsigned start_state, input slip2_write_e write);
  longint unsigned state = start_state;
  int gaps[3];
  int direction;
  int pick;
  int index = -1;
  int value = 0;
  int start_code;

  state = step(state);
  direction = (scramble(state) % 4 == 0) ? -1 : 1;
  foreach (gaps[i]) begin
    state   = step(state);
    gaps[i] = int'(scramble(state) % (Slip2EventGapMax + 1));
  end
  state = step(state);
  pick  = int'(scramble(state) % 4);
  state = step(state);
  if (write == SLIP2_WRITE_HELD)
    index = (pick == 0) ? EC_TAIL_INDEX : (pick == 1) ? EC_TAPS - 2 : (pick == 2) ? EC_TAPS - 1 :
        int'(scramble(state) % EC_TAPS);
  if (write == SLIP2_WRITE_CHANGE)
    index = (pick < 2) ? EC_TAPS - 1 : (pick == 2) ? EC_TAIL_INDEX : int'(scramble(state) % (EC_TAPS - 1));
  state = step(state);
  value = slip2_uniform(state, 3000);
  if (index == EC_TAIL_INDEX) value += slip2_live_gain();

  start_code = (direction > 0) ? PI_STEPS - 1 : 0;
  if (pi_code != PI_W'(start_code)) slip2_event_walk(start_code);
  slip2_event_triple(direction, gaps, index, write == SLIP2_WRITE_HELD, value);
  state = step(state);
  wait_cycles(longint'(scramble(state) % (Slip2EventRestMax + 1)));
endtask

// Rounds of one kind, then the end of the phase once the last correction window has closed
task automatic slip2_event_rounds(ref longint unsigned state, input int rounds,
                                  input slip2_write_e write, input string when);
  repeat (rounds) begin
    state = step(state);
    slip2_event_round(scramble(state), write);
  end
  wait_cycles(Slip2EventWindow);
  slip2_event_compare(when);
  slip2_event_end();
endtask

// Random coefficients loaded for the event phases
task automatic slip2_event_setup(input longint unsigned start_state, input logic [31:0] tail_word);
  int taps[EC_TAPS];
  int gain;
  longint unsigned state = start_state;
  slip2_draw_coefs(state, taps, gain);
  $display("%s: EC_TAIL 0x%05h, tail gain %0d", test_name, tail_word, gain);
  u_recorder.note("ec_tail_word", $sformatf("0x%05h", tail_word));
  u_recorder.note("tail_gain", $sformatf("%0d", gain));

  slip2_event_load(taps, gain, tail_word);
  slip2_tx_mode = SLIP2_TX_TERNARY;
  wait_cycles(Slip2Settle);
endtask

// Close triples around writes of the value a coefficient holds, checked against the direct form,
// then around writes that change tap 79, g or another tap, checked against the bound
task automatic test_slip2_event();
  int k1;
  int k2;
  logic [31:0] tail_word;
  longint unsigned state = 64'hE7E0_0000_0000_0000 ^ longint'(seed);

  slip2_prepare(PI_STEPS - 1);
  k1 = int'(seed % 3);
  state = step(state);
  k2 = (k1 == 0 || scramble(state) % 2 == 0) ? 0 : k1 + 1 + int'(scramble(step(state)) % 3);
  tail_word = (32'(k1) << EC_TAIL_K1_LSB) | (32'(k2) << EC_TAIL_K2_LSB);
  slip2_event_start("writes of the value held");
  state = step(state);
  slip2_event_setup(scramble(state), tail_word);

  slip2_event_rounds(state, Slip2HeldTriples, SLIP2_WRITE_HELD, "after the writes of the value held");

  slip2_direct = 1'b0;
  slip2_event_start("writes that change tap 79, g or another tap");
  slip2_event_rounds(state, Slip2ChangeTriples, SLIP2_WRITE_CHANGE,
                     "after the writes that change a coefficient");

  slip2_event_finish();
endtask

// Close triples with no write while only leak steps move the taps. The tail section is off, because
// g's own step is not zero at any loop shift while it runs.
task automatic test_slip2_leak();
  loop_mode_e modes[NUM_LOOPS];
  int shift;
  int interval;
  longint unsigned state = 64'h1EA4_0000_0000_0000 ^ longint'(seed);

  slip2_prepare(PI_STEPS - 1);
  slip2_event_start("leak steps around close slips");
  state = step(state);
  slip2_event_setup(scramble(state), '0);
  slip2_direct = 1'b0;

  state = step(state);
  shift = 14 + int'(scramble(state) % 7);
  state = step(state);
  interval = 1 + int'(scramble(state) % 4);
  $display("%s: EC_LEAK shift %0d, interval %0d", test_name, shift, interval);
  u_recorder.note("ec_leak_word", $sformatf("0x%08h", (interval << LEAK_INTERVAL_LSB) | shift));
  apb_write(REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * SCHED_EC_TRAIN), 32'(31));
  apb_write(REG_EC_LEAK, 32'((interval << LEAK_INTERVAL_LSB) | (shift << LEAK_SHIFT_LSB)));
  foreach (modes[k]) modes[k] = MODE_HOLD;
  modes[LOOP_EC] = MODE_TRAIN;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(Slip2EventWindow);

  slip2_event_rounds(state, Slip2LeakTriples, SLIP2_WRITE_NONE, "while the taps leak");

  slip2_event_finish();
endtask

task automatic test_slip2(input string name);
  if (name == "slip2_bound") test_slip2_bound();
  else if (name == "slip2_event") test_slip2_event();
  else if (name == "slip2_leak") test_slip2_leak();
  else test_slip2_pairs();
endtask

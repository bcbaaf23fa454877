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

// Direct form of the sample on adc_data in cycle n, with the taps that hold for that sample
function automatic int slip2_expected(input longint n);
  longint sum = 8;
  longint rounded_state;
  longint tail;
  for (int k = 0; k < EC_TAPS; k++) begin
    sum += longint'(slip2_chain_term(slip2_taps[k]) * slip2_symbol_at(n - slip2_bulk - k));
  end
  rounded_state = (slip2_tail_at(n - 2) + 128) >>> 8;
  tail = (longint'(slip2_gain) * rounded_state + 512) >>> 10;
  if (tail > Slip2TailMax) tail = Slip2TailMax;
  if (tail < -Slip2TailMax - 1) tail = -Slip2TailMax - 1;
  sum = (sum + tail) >>> 4;
  if (sum > Slip2EstimateMax) sum = Slip2EstimateMax;
  if (sum < -Slip2EstimateMax - 1) sum = -Slip2EstimateMax - 1;
  return int'(sum);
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
    slip2_code_before = pi_code;

    sample = slip2_cycle - LAT_FE_ECHO;
    while (slip2_shift_samples.size() > 0 && slip2_shift_samples[0] <= sample) begin
      void'(slip2_shift_samples.pop_front());
      slip2_shift(slip2_shift_directions.pop_front());
    end
    if (sample >= 0) begin
      expected = slip2_expected(sample);
      estimate = int'($signed(u_dut.echo_bus.estimate));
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

task automatic slip2_finish();
  string more = "";
  slip2_running = 1'b0;
  slip2_check_taps();
  u_recorder.note("slips_forward", $sformatf("%0d", slip2_forward));
  u_recorder.note("slips_backward", $sformatf("%0d", slip2_backward));
  if (slip2_failures.size() > 1)
    more = $sformatf(" (%0d more checks failed)", slip2_failures.size() - 1);
  if (slip2_failures.size() != 0) fail({slip2_failures[0], more});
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
  foreach (taps[k]) begin
    state   = step(state);
    taps[k] = slip2_uniform(state, 3000);
  end
  state = step(state);
  gain = slip2_uniform(state, 2000000);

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

task automatic test_slip2(input string name);
  if (name == "slip2_bound") test_slip2_bound();
  else test_slip2_pairs();
endtask

// Training starts after manual mode or a soft reset, and a master started inside a transmit window
localparam int StartTaps[3] = '{0, 7, 15};
localparam logic [31:0] StartTapWords[3] = '{32'h0001_2345, 32'hFFFE_DCBA, 32'h0000_7777};
localparam logic [31:0] StartTailWord = 32'hFFF0_0000;
localparam longint StartTrainCycles = 1000;
localparam longint StartPullCycles = 2000;
localparam longint StartQuietCycles = 1000;
localparam longint StartSettleCycles = 16;
localparam longint StartWindowCycles = 3000;
localparam logic [31:0] StartCtrlEnable = 32'(1 << CTRL_ENABLE);
localparam logic [31:0] StartCtrlManual = 32'((1 << CTRL_ENABLE) | (1 << CTRL_MANUAL));
localparam logic [31:0] StartCtrlSoft = 32'((1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET));
localparam logic [31:0] StartCtrlSoftManual = StartCtrlManual | StartCtrlSoft;

string start_misses[$];

task automatic start_miss(input string reason);
  start_misses.push_back(reason);
  $display("start: MISS %s", reason);
endtask

task automatic start_finish();
  if (start_misses.size() != 0) fail(join_checks(start_misses));
endtask

// In manual mode the timing loop tracks the far end until FREQ has moved. Then every loop holds, the
// line falls silent so that the next start waits in SEQ_WAIT, and the echo taps and tail gain are forced.
task automatic start_prepare(input string when, output longint freq);
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;

  foreach (modes[i]) modes[i] = MODE_HOLD;
  modes[LOOP_TR] = MODE_TRACK;
  u_phy.free_run(1'b0, 1'b1);
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(StartPullCycles);
  apb_write(REG_MANUAL_MODE, '0);

  // The far-end energy average must decay first, or the start leaves SEQ_WAIT at once
  u_phy.free_run(1'b0, 1'b0);
  wait_cycles(StartQuietCycles);

  foreach (StartTaps[i]) apb_write(REG_EC_COEF_BASE + 12'(4 * StartTaps[i]), StartTapWords[i]);
  apb_write(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), StartTailWord);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  foreach (StartTaps[i]) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * StartTaps[i]), word);
    if (word != StartTapWords[i])
      start_miss($sformatf("%s: forced echo tap %0d reads 0x%08h before the start", when, StartTaps[i],
                           word));
  end
  apb_read(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), word);
  if (word != StartTailWord)
    start_miss($sformatf("%s: forced tail gain reads 0x%08h before the start", when, word));

  apb_read(REG_FREQ, word);
  freq = longint'($signed(word));
  if (freq == 0)
    start_miss($sformatf("%s: FREQ still 0 after manual tracking, so a clear cannot be seen", when));
endtask

// Snapshot after the start. A cold start clears the taps, the tail gain and FREQ, a warm one keeps them.
task automatic start_expect(input string when, input bit cold, input longint freq_before);
  logic [31:0] word;
  logic [31:0] expected;

  wait_cycles(StartSettleCycles);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  foreach (StartTaps[i]) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * StartTaps[i]), word);
    expected = cold ? '0 : StartTapWords[i];
    if (word != expected)
      start_miss($sformatf("%s: echo tap %0d reads 0x%08h, expected 0x%08h (%s start)", when, StartTaps[i],
                           word, expected, cold ? "cold" : "warm"));
  end
  apb_read(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), word);
  expected = cold ? '0 : StartTailWord;
  if (word != expected)
    start_miss($sformatf("%s: tail gain reads 0x%08h, expected 0x%08h (%s start)", when, word, expected,
                         cold ? "cold" : "warm"));
  apb_read(REG_FREQ, word);
  if (longint'($signed(word)) != (cold ? 0 : freq_before))
    start_miss($sformatf("%s: FREQ reads %0d, expected %0d (%s start)", when, $signed(word),
                         cold ? 0 : freq_before, cold ? "cold" : "warm"));
  apb_read(REG_STATUS, word);
  if (word[STATUS_STATE_LSB+:STATUS_STATE_W] != SEQ_WAIT)
    start_miss($sformatf("%s: STATUS 0x%08h, the start should wait in SEQ_WAIT", when, word));
  $display("start: %s checked against a %s start", when, cold ? "cold" : "warm");
endtask

// A training runs with one role. Then either a soft reset ends in manual mode with the same role, or
// manual mode is entered with the other role. The next training start must be cold either way, and a
// manual entry after it with an unchanged role must lead to a warm start.
task automatic test_start_cold(input bit role_change);
  longint freq;
  string first = role_change ? "start after manual entry with the other role" :
      "start after a soft reset that ended in manual mode";

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  role_master = role_change;
  u_line.load_profile(profile_path);
  u_phy.free_run(1'b0, 1'b1);
  apply_reset();
  wait_cycles(StartTrainCycles);

  if (role_change) begin
    role_master = !role_master;
    apb_write(REG_CTRL, StartCtrlManual);
  end else begin
    apb_write(REG_CTRL, StartCtrlSoftManual);
    wait_cycles(8);
    apb_write(REG_CTRL, StartCtrlManual);
  end
  start_prepare(first, freq);
  apb_write(REG_CTRL, StartCtrlEnable);
  start_expect(first, 1'b1, freq);

  wait_cycles(100);
  apb_write(REG_CTRL, StartCtrlManual);
  start_prepare("start after manual entry with the role of the last start", freq);
  apb_write(REG_CTRL, StartCtrlEnable);
  start_expect("start after manual entry with the role of the last start", 1'b0, freq);
  start_finish();
endtask

// Master started with both ends transmitting, from SEQ_IDLE or at the end of a soft reset. Later the
// PHY control falls silent and starts window 1 with the far end off, where nothing may fail.
longint start_irq_cycles = 0;
bit start_irq_watch = 1'b0;

always @(posedge clk) if (start_irq_watch && irq) start_irq_cycles++;

task automatic test_far_start(input bit soft_reset);
  logic [31:0] word;
  logic [31:0] fails;
  int retrains_before;
  int retrains_after;
  longint delay = 200 + longint'(scramble(64'(seed)) % 2801);
  longint gap = 300 + longint'(scramble(64'(seed) + 64'd7) % 2701);
  seq_state_e state;

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  void'($value$plusargs("delay=%d", delay));
  void'($value$plusargs("gap=%d", gap));
  role_master = 1'b1;
  u_line.load_profile(profile_path);
  u_phy.set_windows(30000, 40000, 30000, 30000);
  u_phy.free_run(1'b1, 1'b1);
  $display("%s: %s master, %s, silent after %0d symbols for %0d", test_name, u_line.profile_name,
           soft_reset ? "soft reset" : "start from SEQ_IDLE", delay, gap);

  apply_reset();
  if (!soft_reset) apb_write(REG_CTRL, '0);
  startup_program_tail();
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TRAIN_FAIL));
  wait_cycles(200);
  if (soft_reset) begin
    apb_write(REG_CTRL, StartCtrlSoft);
    wait_cycles(8);
  end
  apb_write(REG_CTRL, StartCtrlEnable);
  wait_cycles(delay);

  // Silent gap, then window 1 with our transmitter alone
  u_phy.free_run(1'b0, 1'b0);
  apb_write(REG_TRAIN_FAIL, 32'((1 << FAIL_W) - 1));
  apb_write(REG_IRQ_STATUS, 32'((1 << IRQ_W) - 1));
  startup_read_counter(CNT_RETRAIN, retrains_before);
  start_irq_watch = 1'b1;
  wait_cycles(gap);
  u_phy.start_training();
  wait_cycles(StartWindowCycles);
  start_irq_watch = 1'b0;

  apb_read(REG_TRAIN_FAIL, fails);
  apb_read(REG_IRQ_STATUS, word);
  startup_read_counter(CNT_RETRAIN, retrains_after);
  if (fails[FAIL_W-1:0] != '0)
    start_miss($sformatf("TRAIN_FAIL 0x%02h with the far end silent since the gap", fails[FAIL_W-1:0]));
  if (word[IRQ_TRAIN_FAIL]) start_miss($sformatf("IRQ_STATUS 0x%02h has TRAIN_FAIL", word[IRQ_W-1:0]));
  if (start_irq_cycles != 0) start_miss($sformatf("irq high in %0d cycles", start_irq_cycles));
  if (retrains_after != retrains_before)
    start_miss($sformatf("CNT_RETRAIN went from %0d to %0d", retrains_before, retrains_after));
  apb_read(REG_STATUS, word);
  state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);
  $display("far_start: %s %0d symbols into window 1, TRAIN_FAIL 0x%02h, CNT_RETRAIN %0d", state.name(),
           StartWindowCycles, fails[FAIL_W-1:0], retrains_after);
  start_finish();
endtask

// Short directed runs for the cover points that the other tests leave open
localparam int CoverSettle = 300;
localparam int CoverEchoTimeout = 4;
localparam int CoverAcqTimeout = 1;
localparam int CoverGearDwell = 24;
localparam int CoverSlipGap = 10;
localparam longint CoverClipSymbols = 200;
localparam real CoverClipRms = 2.0;

task automatic cover_expect_state(input seq_state_e expected, input string when);
  logic [31:0] word;
  seq_state_e state;
  apb_read(REG_STATUS, word);
  state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);
  if (state != expected)
    fail($sformatf("%s: state %s, expected %s", when, state.name(), expected.name()));
endtask

task automatic cover_expect_fail(input int reason, input string when);
  logic [31:0] word;
  apb_read(REG_TRAIN_FAIL, word);
  if (word[FAIL_W-1:0] != FAIL_W'(1 << reason))
    fail($sformatf("%s: TRAIN_FAIL 0x%02h, expected only bit %0d", when, word[FAIL_W-1:0], reason));
  apb_write(REG_TRAIN_FAIL, word);
endtask

task automatic cover_expect_counter(input cnt_e index, input int expected, input string when);
  logic [31:0] word;
  int count;
  apb_read(REG_CNT_BASE + 12'(4 * int'(index)), word);
  count = int'(word[CNT_W-1:0]);
  if (count != expected)
    fail($sformatf("%s: %s reads %0d, expected %0d", when, index.name(), count, expected));
endtask

task automatic cover_ctrl(input bit enable, input bit manual);
  apb_write(REG_CTRL, 32'((int'(manual) << CTRL_MANUAL) | (int'(enable) << CTRL_ENABLE)));
  wait_cycles(4);
endtask

// Disable and manual entry, retrains and failures, the master's WAIT rule after a retrain, and every
// loop mode on every gear in manual mode
task automatic test_cover_sequencer();
  loop_mode_e modes[NUM_LOOPS];
  loop_mode_e sweep[3] = '{MODE_TRAIN, MODE_TRACK, MODE_TRACK_FD};
  logic [31:0] word;

  if (profile_path.len() == 0) fail("cover_sequencer needs +profile=");
  u_line.load_profile(profile_path);
  role_master = 1'b1;
  u_phy.free_run(1'b0, 1'b0);
  apply_reset();
  wait_cycles(8);

  // Overrides and a retrain in WAIT
  cover_expect_state(SEQ_WAIT, "after reset");
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  cover_expect_state(SEQ_WAIT, "retrain in WAIT");
  cover_expect_counter(CNT_RETRAIN, 1, "retrain in WAIT");
  cover_ctrl(1'b0, 1'b0);
  cover_expect_state(SEQ_IDLE, "disable in WAIT");
  cover_ctrl(1'b1, 1'b1);
  cover_expect_state(SEQ_MANUAL, "manual from IDLE");
  cover_ctrl(1'b0, 1'b1);
  cover_expect_state(SEQ_IDLE, "disable in MANUAL");
  cover_ctrl(1'b1, 1'b1);
  cover_ctrl(1'b1, 1'b0);
  cover_expect_state(SEQ_WAIT, "manual off");
  cover_ctrl(1'b1, 1'b1);
  cover_expect_state(SEQ_MANUAL, "manual from WAIT");

  // Every loop mode on every gear, with the AGC clipping while blind
  foreach (sweep[m]) begin
    for (int gear_index = 0; gear_index < GEAR_COUNT; gear_index++) begin
      foreach (modes[k]) modes[k] = sweep[m];
      apb_write(REG_MANUAL_MODE, manual_word(modes, gear_index));
      if (sweep[m] == MODE_TRAIN && gear_index == 0) begin
        u_line.interference(CoverClipSymbols, CoverClipRms);
        wait_cycles(int'(CoverClipSymbols));
      end
      wait_cycles(CoverGearDwell);
    end
  end
  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));

  // Echo timeout in window 1. The retrain starts while our transmitter is on, so the master must
  // stay in WAIT until it has seen the transmitter low.
  apb_write(REG_SEQ_TIMEOUT_ECHO, CoverEchoTimeout);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE) | 32'(1 << CTRL_SOFT_RESET));
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(16 * CoverEchoTimeout + CoverSettle);
  cover_expect_fail(FAIL_ECHO_TIMEOUT, "window 1 past its timeout");
  cover_expect_state(SEQ_WAIT, "transmitter still on after the echo timeout");
  u_phy.free_run(1'b0, 1'b0);
  wait_cycles(2 * TX_ACTIVE_WINDOW);
  cover_expect_state(SEQ_WAIT, "transmitter off");
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(TX_ACTIVE_WINDOW / 2);
  cover_expect_state(SEQ_ECHO_TRAIN, "transmitter on again after the retrain");
  apb_write(REG_SEQ_TIMEOUT_ECHO, 0);
  cover_ctrl(1'b0, 1'b0);
  cover_ctrl(1'b1, 1'b0);

  // Master search that meets our own transmitter. A long search dwell keeps the search running.
  u_phy.free_run(1'b0, 1'b1);
  apb_read(REG_TR_CFG, word);
  word[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = '1;
  apb_write(REG_TR_CFG, word);
  wait_cycles(CoverSettle + 128);
  cover_expect_state(SEQ_SEARCH, "far end alone");
  u_phy.free_run(1'b1, 1'b1);
  wait_cycles(2 * TX_ACTIVE_WINDOW);
  cover_expect_fail(FAIL_SEARCH, "transmitter on in the search");

  // A role change, then a slave acquisition that times out
  u_phy.free_run(1'b0, 1'b1);
  wait_cycles(CoverSettle);
  role_master = 1'b0;
  // The acquisition timeout also limits the search, so it is written after the retrain
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  apb_write(REG_SEQ_TIMEOUT_ACQ, CoverAcqTimeout);
  wait_cycles(CoverSettle + 16 * CoverAcqTimeout);
  cover_expect_fail(FAIL_ACQ_TIMEOUT, "slave acquisition past its timeout");
  apb_read(REG_STATUS, word);
  if (word[STATUS_ROLE_MASTER]) fail("STATUS.ROLE_MASTER still set after the retrain as slave");

  // Manual entry from a training state, then disable from MANUAL
  cover_ctrl(1'b1, 1'b1);
  cover_expect_state(SEQ_MANUAL, "manual from training");
  cover_ctrl(1'b0, 1'b1);
  cover_expect_state(SEQ_IDLE, "disable");
  u_phy.free_run(1'b0, 1'b0);
  u_recorder.note("test", test_name);
endtask

// Opposite master slips inside the echo canceller's correction window, in both orders. The code is
// forced with every loop held; same-direction slips stay more than 128 cycles apart.
task automatic cover_force_code(input int code, input int cycles);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, code));
  wait_cycles(cycles);
endtask

task automatic test_cover_slips();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;

  if (profile_path.len() == 0) fail("cover_slips needs +profile=");
  u_line.load_profile(profile_path);
  role_master = 1'b1;
  u_phy.free_run(1'b1, 1'b1);
  apply_reset();
  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  apb_write(REG_IRQ_STATUS, '1);

  // Backward then forward, then a walk up to the wrap and forward then backward
  cover_force_code(0, 8);
  cover_force_code(PI_STEPS - 1, CoverSlipGap);
  cover_force_code(0, CoverSettle);
  cover_force_code(60, 80);
  cover_force_code(120, 80);
  cover_force_code(0, CoverSlipGap + 8);
  cover_force_code(PI_STEPS - 1, CoverSettle);

  cover_expect_counter(CNT_SLIP_FWD, 2, "after the slips");
  cover_expect_counter(CNT_SLIP_BWD, 2, "after the slips");
  apb_read(REG_IRQ_STATUS, word);
  if (!word[IRQ_SLIP]) fail("IRQ_STATUS.SLIP not set after four slips");
  apb_write(REG_FORCE_PI, '0);
  u_recorder.note("test", test_name);
endtask

// Slave schedules on short windows: a retrain in RESUME, a qualification timeout, and a retrain in
// LINK_UP. The windows leave the slave the times that the sequencer document gives, with some margin.
localparam longint CoverWindow1 = 14000;
localparam longint CoverWindow2 = 20000;
localparam longint CoverWindow3 = 3000;
localparam longint CoverWindow4Timeout = 6000;
localparam longint CoverScheduleLimit = 60000;
localparam int CoverPollGap = 16;

task automatic cover_wait_state(input seq_state_e target, input longint limit, input string when);
  logic [31:0] word;
  longint waited = 0;
  forever begin
    apb_read(REG_STATUS, word);
    if (seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]) == target) return;
    if (waited > limit) fail($sformatf("%s: no %s within %0d cycles", when, target.name(), limit));
    wait_cycles(CoverPollGap);
    waited += CoverPollGap;
  end
endtask

task automatic cover_wait_fail(input int reason, input longint limit, input string when);
  logic [31:0] word;
  longint waited = 0;
  forever begin
    apb_read(REG_TRAIN_FAIL, word);
    if (word[reason]) return;
    if (waited > limit)
      fail($sformatf("%s: TRAIN_FAIL bit %0d not set within %0d cycles", when, reason, limit));
    wait_cycles(CoverPollGap);
    waited += CoverPollGap;
  end
endtask

task automatic test_cover_windows();
  logic [31:0] word;

  if (profile_path.len() == 0) fail("cover_windows needs +profile=");
  u_line.load_profile(profile_path);
  role_master = 1'b0;
  u_phy.set_windows(CoverWindow1, CoverWindow2, CoverWindow3, CoverWindow4Timeout);
  apply_reset();
  startup_program_tail();
  u_phy.start_training();

  // Retrain in RESUME
  cover_wait_state(SEQ_RESUME, CoverScheduleLimit, "first schedule");
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  apb_read(REG_STATUS, word);
  if (seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]) == SEQ_RESUME)
    fail("still in RESUME after a retrain request");

  // Qualification that times out on the next schedule. QUALIFY lasts 16 cycles, so we poll the
  // failure bit instead of the state.
  apb_write(REG_SEQ_TIMEOUT_QUALIFY, 1);
  cover_wait_fail(FAIL_QUALIFY_TIMEOUT, 2 * CoverScheduleLimit, "second schedule");
  apb_write(REG_SEQ_TIMEOUT_QUALIFY, 0);

  // Link up on the next schedule, then a retrain
  cover_wait_state(SEQ_LINK_UP, 2 * CoverScheduleLimit, "third schedule");
  if (!link_ok) fail("LINK_UP without link_ok");
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  if (link_ok) fail("link_ok still high after a retrain request in LINK_UP");
  cover_expect_state(SEQ_WAIT, "retrain in LINK_UP");
  u_recorder.note("test", test_name);
endtask

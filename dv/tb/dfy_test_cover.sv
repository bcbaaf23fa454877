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

// Fast schedule for the override sweep
// Every gear lasts one cycle and each threshold holds its state until the sweep lets it pass.
// FAR_END_THRESH sits at its maximum in WAIT and while the echo trains, so that the tail of an
// earlier far end cannot end WAIT and the untrained echo reads as quiet, with echo_done once echo_fed
// is high and the hold-off has run. Lowering it then lets the untrained echo count as a far end.
//
// MSE_CFG.SHIFT is 6 because echo_fed never rises on random symbols at 2 and is low in most cycles at
// 4. At 6 echo_quiet normally rises right after the 512-cycle hold-off, but a density dip late in the
// hold-off delays echo_fed by a 128-cycle run plus the recovery, so we hold each echo-training window
// for two runs past the hold-off.
localparam logic [31:0] CoverThreshMax = 32'h000F_FFFF;
localparam logic [31:0] CoverLevelMax = 32'h0000_1FFF;
localparam logic [31:0] CoverFarThresh = 400;
localparam int CoverMseShift = 6;
localparam int CoverFedRun = 128;
localparam int CoverQuietHoldoff = 8 << CoverMseShift;
localparam int CoverQuietWait = CoverQuietHoldoff + 2 * CoverFedRun;
localparam int CoverSearchDwell = 8;
localparam int CoverLossTime = 1;
localparam int CoverStateLimit = 4000;
localparam int CoverGearSettle = 32;
localparam int CoverApbCycles = 3;
localparam int CoverBackwardSlips = 4;
localparam int CoverWalkCycles = 72;

// echo_quiet is not in the register bank, so it is taken from inside the block only to tell a short
// echo-training wait from a stall later in the schedule
logic cover_echo_quiet;
assign cover_echo_quiet = u_dut.u_sequencer.u_fsm.echo_quiet;

task automatic cover_fast_schedule();
  logic [31:0] word;
  logic [APB_ADDR_W-1:0] address;

  for (int schedule = 0; schedule < NUM_SCHED; schedule++) begin
    for (int gear_index = 0; gear_index < GEAR_COUNT; gear_index++) begin
      address = REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * schedule + 4 * gear_index);
      apb_read(address, word);
      word[GEAR_DWELL_LSB+:DWELL_W] = '0;
      apb_write(address, word);
    end
  end
  apb_read(REG_TR_CFG, word);
  word[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = TR_SEARCH_DWELL_W'(CoverSearchDwell);
  apb_write(REG_TR_CFG, word);
  apb_write(REG_SEQ_TIMEOUT_ECHO, 0);
  apb_write(REG_SEQ_TIMEOUT_ACQ, 0);
  apb_write(REG_SEQ_TIMEOUT_QUALIFY, 0);
  apb_write(REG_MSE_CFG, CoverMseShift);
  apb_write(REG_QUAL_TIME, 0);
  apb_write(REG_LOSS_THRESH, CoverThreshMax);
  apb_write(REG_LOSS_TIME, CoverLossTime);
endtask

// Disable or manual entry in the current state, checked through STATUS
task automatic cover_override(input seq_state_e source, input bit manual);
  string when = $sformatf("%s from %s", manual ? "manual entry" : "disable", source.name());
  cover_ctrl(manual, manual);
  cover_expect_state(manual ? SEQ_MANUAL : SEQ_IDLE, when);
endtask

// LINK_UP to LOSS on the loss rule, with the override landing in the single LOSS cycle. LEVEL_MIN at
// its maximum makes the loss condition true from the cycle after the write, so LOSS is the state
// max(1, 16 x LOSS_TIME) + 1 cycles after it. The bus model puts CoverApbCycles cycles between two
// writes issued back to back, so we wait the rest of the loss delay between them.
task automatic cover_override_loss(input bit manual);
  int losses_before;
  int losses_after;
  int retrains_before;
  int retrains_after;
  string when = manual ? "manual entry from SEQ_LOSS" : "disable from SEQ_LOSS";

  startup_read_counter(CNT_LINK_LOSS, losses_before);
  startup_read_counter(CNT_RETRAIN, retrains_before);
  apb_write(REG_LEVEL_MIN, CoverLevelMax);
  wait_cycles(16 * CoverLossTime + 1 - CoverApbCycles);
  apb_write(REG_CTRL, 32'((int'(manual) << CTRL_MANUAL) | (int'(manual) << CTRL_ENABLE)));
  wait_cycles(4);
  cover_expect_state(manual ? SEQ_MANUAL : SEQ_IDLE, when);
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  startup_read_counter(CNT_RETRAIN, retrains_after);
  if (losses_after != losses_before + 1)
    fail($sformatf("%s: CNT_LINK_LOSS moved by %0d, expected 1", when, losses_after - losses_before));
  if (retrains_after != retrains_before)
    fail($sformatf("%s: a retrain was counted, so LOSS was left before the override", when));
  apb_write(REG_LEVEL_MIN, 0);
endtask

// Runs the fast schedule from IDLE or MANUAL as far as the target state. With SEQ_IDLE or SEQ_LOSS as
// the target it stops in LINK_UP.
task automatic cover_run_to(input bit master, input seq_state_e target);
  role_master = master;
  u_phy.free_run(1'b0, 1'b0);
  wait_cycles(2 * TX_ACTIVE_WINDOW);
  apb_write(REG_DD_THRESH, 0);
  apb_write(REG_QUAL_THRESH, 0);
  apb_write(REG_LEVEL_MIN, 0);
  apb_write(REG_FAR_END_THRESH, CoverThreshMax);
  cover_ctrl(1'b1, 1'b0);
  cover_expect_state(SEQ_WAIT, "fast schedule start");
  if (target == SEQ_WAIT) return;

  // Windows 1 and 2
  if (master) begin
    u_phy.free_run(1'b1, 1'b0);
    cover_wait_state(SEQ_ECHO_TRAIN, CoverStateLimit, "fast window 1");
    if (target == SEQ_ECHO_TRAIN) return;
    u_phy.free_run(1'b0, 1'b1);
    apb_write(REG_FAR_END_THRESH, CoverFarThresh);
    cover_wait_state(SEQ_SEARCH, CoverStateLimit, "fast search");
    if (target == SEQ_SEARCH) return;
  end else begin
    u_phy.free_run(1'b0, 1'b1);
    apb_write(REG_FAR_END_THRESH, CoverFarThresh);
  end
  cover_wait_state(SEQ_ACQ_BLIND, CoverStateLimit, "fast blind acquisition");
  if (target == SEQ_ACQ_BLIND) return;
  apb_write(REG_DD_THRESH, CoverThreshMax);
  cover_wait_state(SEQ_ACQ_DD, CoverStateLimit, "fast decision-directed acquisition");
  if (target == SEQ_ACQ_DD) return;
  wait_cycles(CoverGearSettle);

  // Echo training of window 3 (master) or 2 (slave)
  apb_write(REG_FAR_END_THRESH, CoverThreshMax);
  u_phy.free_run(1'b1, 1'b0);
  cover_wait_state(master ? SEQ_ECHO_TRAIN : SEQ_HOLDOVER, CoverStateLimit, "fast echo training");
  if (target == SEQ_HOLDOVER) return;
  wait_cycles(CoverQuietWait + CoverGearSettle);
  if (!cover_echo_quiet)
    fail($sformatf("fast echo training: echo_quiet still low %0d cycles into the window",
                   CoverQuietWait + CoverGearSettle));
  if (master) begin
    u_phy.free_run(1'b1, 1'b1);
    apb_write(REG_FAR_END_THRESH, CoverFarThresh);
  end else begin
    u_phy.free_run(1'b0, 1'b1);
    apb_write(REG_FAR_END_THRESH, CoverFarThresh);
    cover_wait_state(SEQ_RESUME, CoverStateLimit, "fast resume");
    if (target == SEQ_RESUME) return;
    wait_cycles(2 * TX_ACTIVE_WINDOW);
    u_phy.free_run(1'b1, 1'b1);
  end

  // Window 4
  cover_wait_state(SEQ_QUALIFY, CoverStateLimit, "fast qualification");
  if (target == SEQ_QUALIFY) return;
  apb_write(REG_QUAL_THRESH, CoverThreshMax);
  cover_wait_state(SEQ_LINK_UP, CoverStateLimit, "fast link up");
  if (!link_ok) fail("fast schedule: LINK_UP without link_ok");
endtask

// Runs the fast schedule as far as the source state and overrides it there
task automatic cover_override_from(input bit master, input seq_state_e source, input bit manual);
  cover_run_to(master, source);
  if (source == SEQ_LOSS) cover_override_loss(manual);
  else if (source != SEQ_IDLE) cover_override(source, manual);
endtask

// A disable and a manual entry from every training state: the master's path through windows 1 to
// 4 and the slave's HOLDOVER and RESUME
task automatic cover_override_sweep();
  seq_state_e master_states[8] = '{SEQ_WAIT, SEQ_ECHO_TRAIN, SEQ_SEARCH, SEQ_ACQ_BLIND, SEQ_ACQ_DD,
                                   SEQ_QUALIFY, SEQ_LINK_UP, SEQ_LOSS};
  seq_state_e slave_states[2] = '{SEQ_HOLDOVER, SEQ_RESUME};

  cover_fast_schedule();
  for (int manual = 0; manual < 2; manual++) begin
    foreach (master_states[k]) cover_override_from(1'b1, master_states[k], manual[0]);
    foreach (slave_states[k]) cover_override_from(1'b0, slave_states[k], manual[0]);
  end
endtask

// Four net backward slips in LINK_UP fill the output buffer, which is a loss. The forced code walks
// down to 1 and steps back over the wrap each time, with every walk shorter than half a turn so that
// it never crosses the wrap the other way. Same-direction slips stay more than 128 cycles apart.
task automatic cover_buffer_loss();
  int losses_before;
  int losses_after;
  int slips_before;
  int slips_after;
  logic [31:0] word;

  cover_override_from(1'b1, SEQ_IDLE, 1'b0);
  startup_read_counter(CNT_LINK_LOSS, losses_before);
  startup_read_counter(CNT_SLIP_BWD, slips_before);
  for (int slip = 0; slip < CoverBackwardSlips; slip++) begin
    cover_force_code(PI_STEPS / 2, CoverWalkCycles);
    cover_force_code(1, CoverWalkCycles);
    cover_force_code(PI_STEPS - 1, CoverSlipGap);
  end
  wait_cycles(CoverSettle);
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  startup_read_counter(CNT_SLIP_BWD, slips_after);
  if (slips_after - slips_before < CoverBackwardSlips)
    fail($sformatf("CNT_SLIP_BWD moved by %0d in LINK_UP, expected at least %0d",
                   slips_after - slips_before, CoverBackwardSlips));
  if (losses_after != losses_before + 1)
    fail($sformatf("CNT_LINK_LOSS moved by %0d on a full output buffer, expected 1",
                   losses_after - losses_before));
  if (link_ok) fail("link_ok still high after the output buffer filled");
  apb_read(REG_STATUS, word);
  if (word[STATUS_LINK_OK]) fail("STATUS.LINK_OK still set after the output buffer filled");
  apb_write(REG_FORCE_PI, '0);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
endtask

// CMD.RETRAIN into the single LOSS cycle or into the last LINK_UP cycle, whose edge declares the loss.
// Either way one retrain starts, and the loss and the retrain each count once. A CMD write acts in its
// own access phase and a CTRL write one cycle later, so the retrain lands one cycle after the overrides
// above. The state in the access phase of the write is taken from inside the block only to confirm
// that the write landed where it was aimed.
seq_state_e cover_cmd_state = SEQ_IDLE;

always @(posedge clk) begin
  if (psel && penable && pready && pwrite && paddr == REG_CMD)
    cover_cmd_state = seq_state_e'(u_dut.cfg_bus.status.state);
end

task automatic cover_retrain_at_loss(input bit in_loss);
  int losses_before;
  int losses_after;
  int retrains_before;
  int retrains_after;
  seq_state_e aimed = in_loss ? SEQ_LOSS : SEQ_LINK_UP;
  string when = $sformatf("retrain in %s as the loss is declared", aimed.name());

  cover_override_from(1'b1, SEQ_IDLE, 1'b0);
  startup_read_counter(CNT_LINK_LOSS, losses_before);
  startup_read_counter(CNT_RETRAIN, retrains_before);
  apb_write(REG_LEVEL_MIN, CoverLevelMax);
  wait_cycles(16 * CoverLossTime + 1 + int'(in_loss) - CoverApbCycles);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(1);
  if (cover_cmd_state != aimed)
    fail($sformatf("%s: the write landed in %s", when, cover_cmd_state.name()));
  wait_cycles(3);
  cover_expect_state(SEQ_WAIT, when);
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  startup_read_counter(CNT_RETRAIN, retrains_after);
  if (losses_after != losses_before + 1)
    fail($sformatf("%s: CNT_LINK_LOSS moved by %0d, expected 1", when, losses_after - losses_before));
  if (retrains_after != retrains_before + 1)
    fail($sformatf("%s: CNT_RETRAIN moved by %0d, expected 1", when, retrains_after - retrains_before));
  if (link_ok) fail($sformatf("%s: link_ok still high", when));
  apb_write(REG_LEVEL_MIN, 0);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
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

  cover_override_sweep();
  cover_buffer_loss();
  expect_rx_idle_zero(1'b1);
  u_recorder.note("test", test_name);
endtask

// A loss time lowered below a loss run that has already lasted longer ends the run at its next
// comparison, long before the old loss time
localparam int CoverLongLossTime = 100;
localparam int CoverLowerAfter = 500;

task automatic cover_lowered_loss_time();
  int losses_before;
  int losses_after;

  cover_override_from(1'b1, SEQ_IDLE, 1'b0);
  startup_read_counter(CNT_LINK_LOSS, losses_before);
  apb_write(REG_LOSS_TIME, CoverLongLossTime);
  apb_write(REG_LEVEL_MIN, CoverLevelMax);
  wait_cycles(CoverLowerAfter);
  if (!link_ok) fail("link_ok fell before the loss time was lowered");
  apb_write(REG_LOSS_TIME, CoverLossTime);
  wait_cycles(2 * 16 * CoverLossTime + 8);
  if (link_ok) fail("link_ok still high after the loss time was lowered below the loss run");
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  if (losses_after != losses_before + 1)
    fail($sformatf("lowered loss time: CNT_LINK_LOSS moved by %0d, expected 1",
                   losses_after - losses_before));
  apb_write(REG_LEVEL_MIN, 0);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
endtask

// Checks of the meetings and lowered limits below: every miss is reported, and the test fails at
// its end
int cover_misses = 0;

task automatic cover_check(input bit ok, input string what);
  if (ok) return;
  cover_misses++;
  $display("cover: MISS %s", what);
endtask

// Cycle log for the failure meetings: the access phases of CTRL, CMD and TRAIN_FAIL writes, the last
// echo training cycle before WAIT and the cycle with ECHO_TIMEOUT on the status bus. The state and the
// event are taken from inside the block only to find the failure's cycle and to confirm that a write
// landed there. The outcomes are read over APB.
longint cover_cycle = 0;
longint cover_ctrl_access = -1;
longint cover_cmd_access = -1;
longint cover_fail_write_access = -1;
longint cover_train_last = -1;
longint cover_fail_event = -1;
seq_state_e cover_state_last = SEQ_IDLE;

always @(posedge clk) begin
  seq_state_e state;
  state = seq_state_e'(u_dut.cfg_bus.status.state);
  if (psel && penable && pready && pwrite) begin
    if (paddr == REG_CTRL) cover_ctrl_access = cover_cycle;
    if (paddr == REG_CMD) cover_cmd_access = cover_cycle;
    if (paddr == REG_TRAIN_FAIL) cover_fail_write_access = cover_cycle;
  end
  if (cover_state_last == SEQ_ECHO_TRAIN && state == SEQ_WAIT) cover_train_last = cover_cycle - 1;
  if (u_dut.cfg_bus.status.fail_event[FAIL_ECHO_TIMEOUT]) cover_fail_event = cover_cycle;
  cover_state_last = state;
  cover_cycle++;
end

// Starts window 1 from IDLE with our transmitter on and writes address so that its access phase is
// delay cycles after that of the CTRL write. A write returns at the edge that ends its access phase,
// where the log has not yet seen it, and the next one has its access phase three cycles later, or two
// back to back.
task automatic cover_start_and_write(input longint delay, input logic [APB_ADDR_W-1:0] address,
                                     input logic [31:0] data, output longint start);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  @(negedge clk);
  start = cover_ctrl_access;
  if (delay == 2) apb.back_to_back();
  else if (delay > 2) wait_cycles(delay - 3);
  else fail($sformatf("no write can land %0d cycles after the CTRL write", delay));
  apb_write(address, data);
endtask

// A training failure at a known cycle: window 1 with SEQ_TIMEOUT_ECHO at 1 ends in ECHO_TIMEOUT 16
// cycles after it starts, before echo_quiet can end it. The first run measures the cycles from the
// CTRL write that starts training to the last ECHO_TRAIN cycle and to the failure event, and the later
// runs aim a CMD.RETRAIN and TRAIN_FAIL writes of 1 there. A write of 1 one cycle after the event
// clears the bit, which shows the aim.
localparam int CoverFailTimeout = 1;

task automatic cover_failure_meetings();
  longint start;
  longint last_delay;
  longint event_delay;
  logic [31:0] fail_word;
  logic [31:0] irq_word;
  int retrains_before;
  int retrains_after;

  role_master = 1'b1;
  cover_ctrl(1'b0, 1'b0);
  apb_write(REG_SEQ_TIMEOUT_ECHO, CoverFailTimeout);
  apb_write(REG_FAR_END_THRESH, CoverThreshMax);
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(2 * TX_ACTIVE_WINDOW);

  // Failure alone
  apb_write(REG_TRAIN_FAIL, 32'h1F);
  startup_read_counter(CNT_RETRAIN, retrains_before);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  @(negedge clk);
  start = cover_ctrl_access;
  wait_cycles(16 * CoverFailTimeout + CoverSettle);
  last_delay = cover_train_last - start;
  event_delay = cover_fail_event - start;
  $display("cover: echo timeout alone, last ECHO_TRAIN cycle %0d and event %0d cycles after the CTRL write",
           last_delay, event_delay);
  if (cover_train_last < start || cover_fail_event < start) fail("window 1 did not end in ECHO_TIMEOUT");
  cover_expect_fail(FAIL_ECHO_TIMEOUT, "echo timeout alone");
  startup_read_counter(CNT_RETRAIN, retrains_after);
  cover_check(retrains_after == retrains_before + 1,
              $sformatf("echo timeout alone: CNT_RETRAIN moved by %0d, expected 1",
                        retrains_after - retrains_before));
  cover_ctrl(1'b0, 1'b0);

  // CMD.RETRAIN in the last ECHO_TRAIN cycle, whose edge declares the failure
  apb_write(REG_IRQ_STATUS, 32'h3F);
  startup_read_counter(CNT_RETRAIN, retrains_before);
  cover_start_and_write(last_delay, REG_CMD, 32'(1 << CMD_RETRAIN), start);
  wait_cycles(4);
  if (cover_cmd_access != start + last_delay || cover_cmd_state != SEQ_ECHO_TRAIN ||
      cover_train_last != cover_cmd_access || cover_fail_event != cover_cmd_access + 1)
    fail($sformatf("retrain aimed at the failure: CMD in cycle %0d (%s), last ECHO_TRAIN %0d, event %0d",
                   cover_cmd_access - start, cover_cmd_state.name(), cover_train_last - start,
                   cover_fail_event - start));
  startup_read_counter(CNT_RETRAIN, retrains_after);
  apb_read(REG_TRAIN_FAIL, fail_word);
  apb_read(REG_IRQ_STATUS, irq_word);
  $display("cover: retrain meets the failure: CNT_RETRAIN +%0d, TRAIN_FAIL 0x%02h, IRQ_STATUS 0x%02h",
           retrains_after - retrains_before, fail_word, irq_word);
  cover_check(retrains_after == retrains_before + 1,
              $sformatf("retrain meets failure: CNT_RETRAIN moved by %0d, expected 1",
                        retrains_after - retrains_before));
  cover_check(fail_word == 32'(1 << FAIL_ECHO_TIMEOUT),
              $sformatf("retrain meets failure: TRAIN_FAIL 0x%02h, expected ECHO_TIMEOUT alone",
                        fail_word));
  cover_check(irq_word[IRQ_TRAIN_FAIL], "retrain meets failure: IRQ_STATUS.TRAIN_FAIL clear");
  cover_expect_state(SEQ_WAIT, "retrain meets failure");
  cover_ctrl(1'b0, 1'b0);

  // TRAIN_FAIL write of 1 in the cycle that the new failure reaches the bank, the bit still set
  // from the run before
  apb_write(REG_IRQ_STATUS, 32'h3F);
  cover_start_and_write(event_delay, REG_TRAIN_FAIL, 32'(1 << FAIL_ECHO_TIMEOUT), start);
  wait_cycles(4);
  if (cover_fail_write_access != cover_fail_event)
    fail($sformatf("TRAIN_FAIL write in cycle %0d, failure event in %0d", cover_fail_write_access - start,
                   cover_fail_event - start));
  apb_read(REG_TRAIN_FAIL, fail_word);
  apb_read(REG_IRQ_STATUS, irq_word);
  $display("cover: TRAIN_FAIL write meets the failure: TRAIN_FAIL 0x%02h, IRQ_STATUS 0x%02h", fail_word,
           irq_word);
  cover_check(fail_word == 32'(1 << FAIL_ECHO_TIMEOUT),
              $sformatf("TRAIN_FAIL write meets failure: TRAIN_FAIL 0x%02h, expected ECHO_TIMEOUT",
                        fail_word));
  cover_check(irq_word[IRQ_TRAIN_FAIL], "TRAIN_FAIL write meets failure: IRQ_STATUS.TRAIN_FAIL clear");
  cover_ctrl(1'b0, 1'b0);

  // One cycle later the write clears the bit that the failure has just set
  apb_write(REG_IRQ_STATUS, 32'h3F);
  cover_start_and_write(event_delay + 1, REG_TRAIN_FAIL, 32'(1 << FAIL_ECHO_TIMEOUT), start);
  wait_cycles(4);
  cover_check(cover_fail_write_access == cover_fail_event + 1,
              $sformatf("late TRAIN_FAIL write in cycle %0d, event in %0d", cover_fail_write_access - start,
                        cover_fail_event - start));
  apb_read(REG_TRAIN_FAIL, fail_word);
  apb_read(REG_IRQ_STATUS, irq_word);
  $display("cover: TRAIN_FAIL write one cycle after the failure: TRAIN_FAIL 0x%02h, IRQ_STATUS 0x%02h",
           fail_word, irq_word);
  cover_check(fail_word == '0,
              $sformatf("TRAIN_FAIL write after the failure: TRAIN_FAIL 0x%02h, expected 0", fail_word));
  cover_check(irq_word[IRQ_TRAIN_FAIL], "TRAIN_FAIL write after the failure: IRQ_STATUS.TRAIN_FAIL clear");

  apb_write(REG_IRQ_STATUS, 32'h3F);
  apb_write(REG_SEQ_TIMEOUT_ECHO, 0);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
endtask

// Limits lowered below what has already been counted end the run at its next comparison, long before
// the old limit. Each runs the fast schedule as master with a long limit, waits CoverLowerAfter cycles
// and writes a limit that the count has passed.
localparam int CoverLongLimit = 1000;
localparam int CoverLongGearDwell = 256;
localparam int CoverLowerWithin = 2 * 16 + 8;
localparam int CoverQuietCycles = 200;

// SEARCH_DWELL and SEQ_TIMEOUT_ACQ, in the search and then in the blind acquisition after it
task automatic cover_lowered_search_limits();
  logic [31:0] word;
  logic [PI_W-1:0] code;
  bit still = 1'b1;
  bit moved = 1'b0;

  apb_read(REG_TR_CFG, word);
  word[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = '1;
  apb_write(REG_TR_CFG, word);
  apb_write(REG_SEQ_TIMEOUT_ACQ, CoverLongLimit);
  apb_write(REG_TRAIN_FAIL, 32'h1F);
  cover_run_to(1'b1, SEQ_SEARCH);

  // The search holds its phase for the long dwell and moves on once the dwell is lowered
  wait_cycles(CoverLowerAfter);
  code = pi_code;
  repeat (CoverQuietCycles) begin
    @(posedge clk);
    if (pi_code != code) still = 1'b0;
  end
  word[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = TR_SEARCH_DWELL_W'(CoverSearchDwell);
  apb_write(REG_TR_CFG, word);
  repeat (CoverLowerWithin) begin
    @(posedge clk);
    if (pi_code != code) moved = 1'b1;
  end
  $display("cover: search dwell lowered: code %0d still %b before, moved %b after", code, still, moved);
  cover_check(still, "the search phase moved under the long dwell");
  cover_check(moved, $sformatf("the search phase did not move within %0d cycles of the lowered dwell",
                               CoverLowerWithin));

  // The blind acquisition holds on DD_THRESH at 0 and ends in ACQ_TIMEOUT once the timeout is lowered.
  // The search of the retrain then fails on the same short timeout (SEARCH).
  cover_wait_state(SEQ_ACQ_BLIND, CoverStateLimit, "search after the lowered dwell");
  wait_cycles(CoverLowerAfter);
  apb_read(REG_TRAIN_FAIL, word);
  cover_check(word == '0, $sformatf("TRAIN_FAIL 0x%02h before the acquisition timeout was lowered", word));
  cover_expect_state(SEQ_ACQ_BLIND, "blind acquisition under the long timeout");
  apb_write(REG_SEQ_TIMEOUT_ACQ, 1);
  wait_cycles(CoverLowerWithin);
  apb_read(REG_TRAIN_FAIL, word);
  $display("cover: acquisition timeout lowered: TRAIN_FAIL 0x%02h", word);
  cover_check(word[FAIL_ACQ_TIMEOUT],
              $sformatf("TRAIN_FAIL 0x%02h within %0d cycles of the lowered acquisition timeout", word,
                        CoverLowerWithin));

  apb_write(REG_TRAIN_FAIL, 32'h1F);
  apb_write(REG_SEQ_TIMEOUT_ACQ, 0);
  apb_read(REG_TR_CFG, word);
  word[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = TR_SEARCH_DWELL_W'(CoverSearchDwell);
  apb_write(REG_TR_CFG, word);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
endtask

// QUAL_TIME lowered during a qualification run
task automatic cover_lowered_qual_time();
  cover_run_to(1'b1, SEQ_QUALIFY);
  apb_write(REG_QUAL_TIME, CoverLongLimit);
  apb_write(REG_QUAL_THRESH, CoverThreshMax);
  wait_cycles(CoverLowerAfter);
  cover_check(!link_ok, "link_ok rose under the long qualification time");
  cover_expect_state(SEQ_QUALIFY, "qualification under the long qualification time");
  apb_write(REG_QUAL_TIME, 1);
  wait_cycles(CoverLowerWithin);
  $display("cover: qualification time lowered: link_ok %b", link_ok);
  cover_check(link_ok, $sformatf("link_ok low %0d cycles after the qualification time was lowered",
                                 CoverLowerWithin));
  apb_write(REG_QUAL_TIME, 0);
  u_phy.free_run(1'b0, 1'b0);
  cover_ctrl(1'b0, 1'b0);
endtask

// A gear dwell lowered in ACQ_DD. The master's acquisition is done only with the FFE on gear 3, so with
// a long FFE gear 0 our transmitter ends it in ACQ_TIMEOUT, and once that dwell is lowered it moves on
// to the echo training of window 3.
task automatic cover_lowered_gear_dwell();
  logic [APB_ADDR_W-1:0] address = REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * int'(SCHED_FFE));
  logic [31:0] word;
  logic [31:0] long_word;
  logic [31:0] fail_word;
  logic [31:0] status;

  apb_read(address, word);
  long_word = word;
  long_word[GEAR_DWELL_LSB+:DWELL_W] = DWELL_W'(CoverLongGearDwell);
  for (int lowered = 0; lowered < 2; lowered++) begin
    apb_write(REG_TRAIN_FAIL, 32'h1F);
    apb_write(address, long_word);
    cover_run_to(1'b1, SEQ_ACQ_DD);
    wait_cycles(CoverLowerAfter);
    if (lowered != 0) begin
      apb_write(address, word | 32'(1 << GEAR_DWELL_LSB));
      wait_cycles(CoverLowerWithin);
    end
    apb_write(REG_FAR_END_THRESH, CoverThreshMax);
    u_phy.free_run(1'b1, 1'b0);
    wait_cycles(2 * TX_ACTIVE_WINDOW);
    apb_read(REG_TRAIN_FAIL, fail_word);
    apb_read(REG_STATUS, status);
    $display("cover: gear dwell %s: TRAIN_FAIL 0x%02h, state %0d", lowered ? "lowered" : "long", fail_word,
             status[STATUS_STATE_LSB+:STATUS_STATE_W]);
    if (lowered != 0) begin
      cover_check(fail_word == '0,
                  $sformatf("lowered gear dwell: TRAIN_FAIL 0x%02h, expected none", fail_word));
      cover_check(seq_state_e'(status[STATUS_STATE_LSB+:STATUS_STATE_W]) == SEQ_ECHO_TRAIN,
                  "lowered gear dwell: no echo training of window 3");
    end else begin
      cover_check(fail_word == 32'(1 << FAIL_ACQ_TIMEOUT),
                  $sformatf("long gear dwell: TRAIN_FAIL 0x%02h, expected ACQ_TIMEOUT", fail_word));
    end
    u_phy.free_run(1'b0, 1'b0);
    cover_ctrl(1'b0, 1'b0);
  end
  apb_write(address, word);
  apb_write(REG_TRAIN_FAIL, 32'h1F);
endtask

// A software retrain that meets a link loss, and a loss time lowered during a loss run, on the fast
// schedule as master
task automatic test_cover_retrain_loss();
  if (profile_path.len() == 0) fail("cover_retrain_loss needs +profile=");
  u_line.load_profile(profile_path);
  role_master = 1'b1;
  u_phy.free_run(1'b0, 1'b0);
  apply_reset();
  cover_ctrl(1'b0, 1'b0);
  cover_fast_schedule();
  cover_retrain_at_loss(1'b1);
  cover_retrain_at_loss(1'b0);
  cover_lowered_loss_time();
  cover_failure_meetings();
  cover_lowered_search_limits();
  cover_lowered_qual_time();
  cover_lowered_gear_dwell();
  if (cover_misses != 0) fail($sformatf("%0d checks missed (lines marked MISS)", cover_misses));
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
  expect_rx_idle_zero(1'b1);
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

// AGC loop: reload after reset, blind and decision-directed gain against the model, exact hold
localparam int AgcGainInitTest = 1536;
localparam int AgcGainRestartTest = 1200;
localparam int AgcHoldReads = 8;
localparam int AgcHoldSpacing = 500;
localparam int AgcRestartReads = 12;
localparam real AgcGainTolerancePct = 3.0;

string agc_misses[$];

task automatic agc_check(input string name, input bit passed, input string detail);
  $display("  %-36s %-48s %s", name, detail, passed ? "ok" : "MISS");
  u_recorder.note(name, passed ? "ok" : "miss");
  if (!passed) agc_misses.push_back($sformatf("%s: %s", name, detail));
endtask

task automatic agc_read_gain(output int gain);
  logic [31:0] word;
  apb_read(REG_AGC_GAIN, word);
  gain = int'(word[AGC_GAIN_W-1:0]);
endtask

function automatic logic [31:0] agc_cfg_word(input int target, input int gain_init);
  logic [31:0] word = '0;
  word[AGC_CFG_TARGET_LSB+:X_W-1] = (X_W - 1)'(target);
  word[AGC_CFG_GAIN_INIT_LSB+:AGC_GAIN_W] = AGC_GAIN_W'(gain_init);
  return word;
endfunction

// The gain must read the same value at every one of count reads, spacing cycles apart
task automatic agc_expect_held(input string name, input int expected, input int count,
                               input int spacing);
  int gain;
  int moved = 0;
  int first_moved = expected;
  for (int i = 0; i < count; i++) begin
    agc_read_gain(gain);
    if (gain != expected && moved++ == 0) first_moved = gain;
    wait_cycles(spacing);
  end
  agc_check(name, moved == 0, $sformatf(
            "gain %0d, %0d of %0d reads differ (first %0d)", expected, moved, count, first_moved));
endtask

function automatic real agc_error_pct(input int gain, input int expected);
  return 100.0 * (real'(gain) / real'(expected) - 1.0);
endfunction

task automatic test_agc_loop();
  loop_mode_e modes[NUM_LOOPS];
  int offset_dwell[GEAR_COUNT] = '{16384, 8192, 16384, 0};
  int blind_dwell[GEAR_COUNT] = '{4096, 4096, 8192, 0};
  int track_dwell[GEAR_COUNT] = '{2048, 4096, 8192, 0};
  int gain;
  int gain_blind;
  int gain_track;
  int gain_held;
  int reads[AgcRestartReads];
  int before_restart;
  int seen_restart;
  bit restart_clean;
  logic [31:0] word;
  real blind_error;
  real track_error;

  scenario_line("agc_loop");

  // Reset loads the default, a soft reset the programmed GAIN_INIT, and a write alone neither
  apply_reset();
  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  agc_read_gain(gain);
  agc_check("gain_after_reset", gain == int'(AGC_GAIN_INIT_DEF), $sformatf(
            "reads %0d, expected %0d", gain, AGC_GAIN_INIT_DEF));
  apb_write(REG_AGC_CFG, agc_cfg_word(AGC_TARGET_DEF, AgcGainInitTest));
  agc_read_gain(gain);
  agc_check("gain_after_cfg_write", gain == int'(AGC_GAIN_INIT_DEF), $sformatf(
            "reads %0d, expected %0d", gain, AGC_GAIN_INIT_DEF));
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
  wait_cycles(8);
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  agc_read_gain(gain);
  agc_check("gain_after_soft_reset", gain == AgcGainInitTest, $sformatf(
            "reads %0d, expected GAIN_INIT %0d", gain, AgcGainInitTest));
  agc_expect_held("held_after_soft_reset", AgcGainInitTest, AgcHoldReads, AgcHoldSpacing);
  apb_write(REG_AGC_CFG, agc_cfg_word(AGC_TARGET_DEF, AGC_GAIN_INIT_DEF));

  // Operating point of the model, every loop held and the offset loop on its gears
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  step_gears(modes, offset_dwell);

  // Blind level mode from unit gain, then decision-directed with the slicer wander
  apb_write(REG_FORCE_AGC, force_agc_word(1'b0, scenario_agc_gain));
  apb_write(REG_AGC_GAIN, 32'(AGC_GAIN_INIT_DEF));
  modes[LOOP_AGC] = MODE_TRAIN;
  step_gears(modes, blind_dwell);
  wait_cycles(16384);
  agc_read_gain(gain_blind);
  blind_error = agc_error_pct(gain_blind, scenario_agc_blind_gain);
  agc_check("gain_blind", blind_error <= AgcGainTolerancePct && blind_error >= -AgcGainTolerancePct,
            $sformatf(
            "%0d, model %0d (%.2f %%, within +/-%.0f %%)",
            gain_blind,
            scenario_agc_blind_gain,
            blind_error,
            AgcGainTolerancePct
            ));

  modes[LOOP_AGC] = MODE_TRACK;
  modes[LOOP_BW]  = MODE_TRACK;
  step_gears(modes, track_dwell);
  wait_cycles(16384);
  agc_read_gain(gain_track);
  track_error = agc_error_pct(gain_track, scenario_agc_gain);
  agc_check("gain_track", track_error <= AgcGainTolerancePct && track_error >= -AgcGainTolerancePct,
            $sformatf(
            "%0d, model %0d (%.2f %%, within +/-%.0f %%)",
            gain_track,
            scenario_agc_gain,
            track_error,
            AgcGainTolerancePct
            ));

  // Freeze, then HOLD, each with the far end and the error bus running
  apb_write(REG_FREEZE, 32'(1 << LOOP_AGC));
  agc_read_gain(gain_held);
  agc_expect_held("held_by_freeze", gain_held, AgcHoldReads, AgcHoldSpacing);
  modes[LOOP_AGC] = MODE_HOLD;
  apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));
  apb_write(REG_FREEZE, 32'h0);
  agc_read_gain(gain_held);
  agc_expect_held("held_in_hold_mode", gain_held, AgcHoldReads, AgcHoldSpacing);

  // A force still acts in HOLD, and the forced gain then holds
  apb_write(REG_AGC_GAIN, 32'(gain_held + 100));
  agc_expect_held("forced_in_hold_mode", gain_held + 100, AgcHoldReads, AgcHoldSpacing);

  // Restart: leaving manual mode with both transmitters off starts training, and WAIT holds the
  // AGC at GAIN_INIT for as long as no far end appears
  apb_write(REG_AGC_CFG, agc_cfg_word(AGC_TARGET_DEF, AgcGainRestartTest));
  u_phy.free_run(1'b0, 1'b0);
  wait_cycles(256);
  agc_read_gain(before_restart);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  foreach (reads[i]) agc_read_gain(reads[i]);
  seen_restart  = 0;
  restart_clean = 1'b1;
  foreach (reads[i]) begin
    if (reads[i] == AgcGainRestartTest) seen_restart++;
    else if (seen_restart != 0 || reads[i] != before_restart) restart_clean = 1'b0;
  end
  agc_check("restart_reads", restart_clean && seen_restart >= AgcRestartReads - 3, $sformatf(
            "%0d reads of GAIN_INIT %0d after %0d, first %0d, last %0d",
            seen_restart,
            AgcGainRestartTest,
            before_restart,
            reads[0],
            reads[AgcRestartReads-1]
            ));
  apb_read(REG_STATUS, word);
  agc_check("restart_state", word[3:0] == SEQ_WAIT, $sformatf(
            "STATUS.STATE %0d, expected WAIT", word[3:0]));
  agc_expect_held("held_after_restart", AgcGainRestartTest, AgcHoldReads, AgcHoldSpacing);

  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("gain_blind", $sformatf("%0d", gain_blind));
  u_recorder.note("gain_track", $sformatf("%0d", gain_track));
  $display("%s: %s, blind gain %0d (model %0d), decision-directed %0d (model %0d)", test_name,
           u_line.profile_name, gain_blind, scenario_agc_blind_gain, gain_track, scenario_agc_gain);
  if (agc_misses.size() != 0) begin
    note_cover();
    u_recorder.write_summary();
    fail(join_checks(agc_misses));
  end
endtask

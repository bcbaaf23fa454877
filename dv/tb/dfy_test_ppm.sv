// Slave against a far-end crystal offset: fixed equalizer, timing loop tracking
// The code moves in whole steps and dithers by about one code around the lock point, so the mean
// phase of a locked loop lies within one code of the detector zero.
localparam real LockTolerance = 1.0;

task automatic test_ppm();
  loop_mode_e modes[NUM_LOOPS];
  longint code_moves = 0;
  int pull_in_dwell[GEAR_COUNT] = '{2048, 4096, 4096, 0};
  real phase_error;
  logic [PI_W-1:0] last_code;

  scenario_line("ppm");

  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);

  // Release the code to the loop and pull in on the gear schedule
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  modes[LOOP_TR] = MODE_TRACK;
  apb_write(REG_FORCE_PI, force_pi_word(1'b0, scenario_pi_code));
  step_gears(modes, pull_in_dwell);
  wait_cycles(settle_cycles);

  u_recorder.start(out_folder, scenario_level);
  u_monitor.start();
  u_line.clear_phase();
  last_code = pi_code;
  repeat (symbols) begin
    @(posedge clk);
    if (pi_code != last_code) code_moves++;
    last_code = pi_code;
  end
  u_recorder.stop();
  u_monitor.stop();
  u_monitor.write_files(out_folder);

  note_link_figures();
  u_recorder.note("ppm", $sformatf("%.1f", scenario_ppm));
  u_recorder.note("code_moves", $sformatf("%0d", code_moves));
  u_recorder.note("phase_mean", $sformatf("%.1f", u_line.phase_mean()));
  u_recorder.note("phase_spread", $sformatf("%.1f", u_line.phase_spread()));
  $display("ppm %.1f: %0d symbols, %0d errors, SNR %.2f dB, %0d wraps up, %0d down, %0d code moves",
           scenario_ppm, u_monitor.checked, u_monitor.errors, u_recorder.snr_db(), cover_wrap_up,
           cover_wrap_down, code_moves);
  $display("sampling phase %.1f ticks (spread %.1f), scenario far phase %0d", u_line.phase_mean(),
           u_line.phase_spread(), (scenario_pi_code - int'($floor
           (scenario_fe_offset_ui * PI_STEPS + 0.5)) + 2 * PI_STEPS) % PI_STEPS);
  check_link_figures();

  // Lock point against the model's Mueller-Muller zero
  if (scenario_lock_phase < 0.0) fail("scenario without the model's lock point");
  else begin
    phase_error = u_line.phase_mean() - scenario_lock_phase;
    if (phase_error > real'(PI_STEPS) / 2.0) phase_error -= real'(PI_STEPS);
    if (phase_error < -real'(PI_STEPS) / 2.0) phase_error += real'(PI_STEPS);
    u_recorder.note("lock_phase_model", $sformatf("%.2f", scenario_lock_phase));
    u_recorder.note("lock_phase_error", $sformatf("%.2f", phase_error));
    $display("lock point %.2f ticks, model %.2f, difference %.2f (tolerance %.1f)",
             u_line.phase_mean(), scenario_lock_phase, phase_error, LockTolerance);
    if (phase_error > LockTolerance || phase_error < -LockTolerance)
      fail($sformatf("lock point %.2f ticks, model %.2f", u_line.phase_mean(), scenario_lock_phase
           ));
  end
  if (u_recorder.snr_db() < 21.0)
    fail($sformatf("slicer SNR %.2f dB, target 21 dB", u_recorder.snr_db()));
endtask

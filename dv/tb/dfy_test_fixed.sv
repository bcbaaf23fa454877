// Fixed ideal coefficients from the scenario, zero symbol errors
task automatic test_fixed();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;
  int offset_dwell[GEAR_COUNT] = '{16384, 8192, 16384, 0};

  scenario_line("fixed");

  apply_reset();
  configure_manual(scenario_ofs_mode != 0);

  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);

  // Offset settling
  // The model starts its offset loop from the ideal offset, so the RTL loop must be there too. The
  // record gear alone would need about 2^15 symbols per time constant.
  if (scenario_ofs_mode != 0) begin
    foreach (modes[k]) modes[k] = MODE_HOLD;
    modes[LOOP_OFS] = MODE_TRACK;
    step_gears(modes, offset_dwell);
  end

  u_recorder.start(out_folder, scenario_level);
  u_monitor.start();
  u_line.clear_phase();
  wait_cycles(symbols);
  u_recorder.stop();
  u_monitor.stop();
  u_monitor.write_files(out_folder);

  // Front-end loop states for the model comparison
  apb_read(REG_OFFSET, word);
  u_recorder.note("offset_word", $sformatf("%0d", $signed(word)));
  apb_read(REG_BW, word);
  u_recorder.note("bw_word", $sformatf("%0d", $signed(word)));

  note_link_figures();
  $display("fixed: %s %s, %0d symbols, %0d errors, slicer SNR %.2f dB, lag %0d",
           u_line.profile_name, scenario_master ? string'("master") : string'("slave"),
           u_monitor.checked, u_monitor.errors, u_recorder.snr_db(), u_monitor.lag);
  check_link_figures();
endtask

task automatic note_link_figures();
  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("role", scenario_master ? string'("master") : string'("slave"));
  u_recorder.note("seed", $sformatf("%0d", seed));
  u_recorder.note("cycles", $sformatf("%0d", symbols));
  u_recorder.note("symbols", $sformatf("%0d", u_monitor.checked));
  u_recorder.note("symbol_errors", $sformatf("%0d", u_monitor.errors));
  u_recorder.note("ser", $sformatf("%.3e", real'(u_monitor.errors) / real'(u_monitor.checked + 1)));
  u_recorder.note("snr_db", $sformatf("%.2f", u_recorder.snr_db()));
  u_recorder.note("lag", $sformatf("%0d", u_monitor.lag));
  u_recorder.note("realigns", $sformatf("%0d", u_monitor.realigns));
  u_recorder.note("adc_clips", $sformatf("%0d", u_line.clip_count));
  u_recorder.note("err_samples", $sformatf("%0d", u_recorder.err_lines));
  u_recorder.note("phase_mean", $sformatf("%.1f", u_line.phase_mean()));
endtask

task automatic check_link_figures();
  if (!u_monitor.aligned) fail("receive stream never aligned with the far-end symbols");
  if (u_monitor.checked < symbols * 9 / 10)
    fail($sformatf("only %0d of %0d symbols received", u_monitor.checked, symbols));
  if (u_monitor.errors != 0)
    fail($sformatf("%0d symbol errors in %0d symbols", u_monitor.errors, u_monitor.checked));
endtask

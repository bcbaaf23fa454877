// Echo training with the far end silent, ERLE measured on the slicer input
int erle_adc[$];
real erle_echo[$];
int erle_z[$];
bit erle_on = 1'b0;

// With the far end silent, the AGC at 1.0 and only the FFE main tap, the slicer input is four times
// the residual in ADC LSBs. Subtracting the non-echo part of each sample leaves the residual echo.
always @(posedge clk) begin
  if (erle_on) begin
    erle_adc.push_back(int'($signed(adc_data)));
    erle_echo.push_back(adc_echo);
    erle_z.push_back(u_dut.err_bus.valid ? int'(u_dut.err_bus.slicer_in) : 32'h7FFF_FFFF);
  end
end

function automatic real residual_power(input int lag, input int first, input int last);
  real sum = 0.0;
  real square = 0.0;
  real value;
  int  count = 0;
  for (int c = first; c < last && c + lag < erle_z.size(); c++) begin
    if (erle_z[c+lag] == 32'h7FFF_FFFF) continue;
    value = real'(erle_z[c+lag]) / 4.0 - (real'(erle_adc[c]) - erle_echo[c]);
    sum += value;
    square += value * value;
    count++;
  end
  if (count == 0) return 1.0e30;
  return square / count - (sum / count) * (sum / count);
endfunction

task automatic test_echo_train();
  string target = "test-top-echo";
  real   erle_db;
  void'($value$plusargs("target=%s", target));
  echo_train_run();
  echo_train_erle(erle_db);
  $display("  %-36s %10.2f dB   target >= 40 dB  %-4s [make %s]", "erle_db", erle_db,
           erle_db >= 40.0 ? "ok" : "MISS", target);
  if (erle_db < 40.0) fail($sformatf("ERLE %.2f dB, target 40 dB", erle_db));
endtask

task automatic echo_train_run();
  loop_mode_e modes[NUM_LOOPS];
  int gear_cycles[GEAR_COUNT] = '{1024, 2048, 4096, 0};

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  u_line.load_profile(profile_path);
  if ($test$plusargs("quiet")) begin
    u_line.noise_rms = 0.0;
    u_line.xtalk_rms = 0.0;
  end

  // Slave at code 0 unless a scenario says master
  if (scenario_path.len() > 0) read_scenario(scenario_path);
  else scenario_master = 1'b0;
  role_master = scenario_master;
  u_phy.free_run(1'b1, 1'b0);

  apply_reset();
  program_ec_tail();
  foreach (modes[k]) modes[k] = MODE_HOLD;
  modes[LOOP_EC]  = MODE_TRAIN;
  modes[LOOP_BW]  = MODE_TRAIN;
  modes[LOOP_OFS] = MODE_TRACK;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 1024));

  // The master samples the echo at its own code, so we train there
  if (role_master) begin
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, scenario_pi_code));
    wait_code(scenario_pi_code);
  end
  erle_on = 1'b1;
  u_recorder.start(out_folder, SLICER_LEVEL_DEF);

  // Manual gear schedule, the last gear runs to the end
  for (int gear_index = 0; gear_index < GEAR_COUNT; gear_index++) begin
    apb_write(REG_MANUAL_MODE, manual_word(modes, gear_index));
    if (gear_index < GEAR_COUNT - 1) wait_cycles(gear_cycles[gear_index]);
  end
  wait_cycles(symbols);
  erle_on = 1'b0;
  u_recorder.stop();
endtask

task automatic echo_train_erle(output real erle_db);
  int  first;
  int  last;
  int  best_lag = 0;
  real best_power = 1.0e30;
  real power;
  real echo_power = 0.0;
  real echo_mean = 0.0;

  last  = erle_adc.size() - 32;
  first = last - ((symbols < 80000) ? int'(symbols) / 4 : 20000);
  for (int c = first; c < last; c++) echo_mean += erle_echo[c];
  echo_mean /= real'(last - first);
  for (int c = first; c < last; c++)
    echo_power += (erle_echo[c] - echo_mean) * (erle_echo[c] - echo_mean);
  echo_power /= real'(last - first);

  for (int lag = 8; lag <= 24; lag++) begin
    power = residual_power(lag, first, last);
    if (power < best_power) begin
      best_power = power;
      best_lag   = lag;
    end
  end
  erle_db = 10.0 * $log10(echo_power / best_power);

  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("erle_db", $sformatf("%.2f", erle_db));
  u_recorder.note("residual_lag", $sformatf("%0d", best_lag));
  u_recorder.note("echo_rms_lsb", $sformatf("%.2f", $sqrt(echo_power)));
  $display("%s %s %s: ERLE %.2f dB (echo %.1f LSB rms, residual %.3f LSB rms, lag %0d)", test_name,
           u_line.profile_name, role_master ? "master" : "slave", erle_db, $sqrt(echo_power),
           $sqrt(best_power), best_lag);
endtask

// Echo training with the far end silent, ERLE at the echo subtraction and on the slicer input
typedef enum {
  ERLE_RESIDUAL,
  ERLE_ESTIMATE,
  ERLE_CORRECTION
} erle_view_e;

int erle_adc[$];
real erle_echo[$];
int erle_z[$];
int erle_estimate[$];
int erle_residual[$];
bit erle_on = 1'b0;
bit erle_rounding_caps = 1'b0;
localparam string ErleRoundingNote = "capped by the rounding of the estimate to a SAMPLE LSB";

// Record of every clock
// With the far end silent, the AGC at 1.0 and only the FFE main tap, the slicer input is four times the
// AGC output in ADC LSBs. The echo interface carries the estimate and the residual in SAMPLE units.
always @(posedge clk) begin
  if (erle_on) begin
    erle_adc.push_back(int'($signed(adc_data)));
    erle_echo.push_back(adc_echo);
    erle_z.push_back(u_dut.err_bus.valid ? int'(u_dut.err_bus.slicer_in) : 32'h7FFF_FFFF);
    erle_estimate.push_back(int'(u_dut.echo_bus.estimate));
    erle_residual.push_back(int'(u_dut.echo_bus.residual));
  end
end

// Slicer input over four minus the non-echo part of the sample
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

// Front-end terms of ADC cycle c, in ADC LSBs
// The estimate of ADC cycle c is on the bus in cycle c + LAT_FE_ECHO and its residual in
// c + LAT_FE_RESIDUAL. Taking the non-echo part of the ADC code out of the residual leaves the
// applied echo minus the estimate and the training wander and offset corrections, without the ADC's
// own rounding.
function automatic real echo_path_value(input erle_view_e view, input int c);
  real code = real'(erle_adc[c]);
  real estimate = real'(erle_estimate[c+LAT_FE_ECHO]) / 4.0;
  real residual = real'(erle_residual[c+LAT_FE_RESIDUAL]) / 4.0;
  case (view)
    ERLE_ESTIMATE: return erle_echo[c] - estimate;
    ERLE_CORRECTION: return code - estimate - residual;
    default: return residual - (code - erle_echo[c]);
  endcase
endfunction

function automatic real echo_path_power(input erle_view_e view, input int first, input int last);
  real sum = 0.0;
  real square = 0.0;
  real value;
  for (int c = first; c < last; c++) begin
    value = echo_path_value(view, c);
    sum += value;
    square += value * value;
  end
  sum /= real'(last - first);
  return square / real'(last - first) - sum * sum;
endfunction

function automatic real echo_signal_power(input int first, input int last);
  real sum = 0.0;
  real square = 0.0;
  for (int c = first; c < last; c++) begin
    sum += erle_echo[c];
    square += erle_echo[c] * erle_echo[c];
  end
  sum /= real'(last - first);
  return square / real'(last - first) - sum * sum;
endfunction

// One line per clock of the ERLE record, as sampled in that clock
task automatic write_echo_path();
  int fd;
  fd = $fopen({out_folder, "echo_path.txt"}, "w");
  if (fd == 0) fail($sformatf("cannot write echo_path.txt in %s", out_folder));
  $fdisplay(fd, "# adc_data adc_echo echo.estimate echo.residual");
  foreach (erle_adc[c])
    $fdisplay(
        fd, "%0d %.6f %0d %0d", erle_adc[c], erle_echo[c], erle_estimate[c], erle_residual[c]
    );
  $fclose(fd);
endtask

task automatic test_echo_train();
  string target = "test-top-echo";
  real   erle_db;
  void'($value$plusargs("target=%s", target));
  echo_train_run();
  echo_train_erle(erle_db);
  $display("  %-36s %10.2f dB   target >= 40 dB  %-4s [make %s]", "erle_db", erle_db,
           erle_db >= 40.0 ? "ok" : "MISS", target);
  if (erle_db < 40.0) begin
    note_cover();
    u_recorder.write_summary();
    if (erle_rounding_caps)
      fail($sformatf("ERLE %.2f dB, target 40 dB, %s", erle_db, ErleRoundingNote));
    fail($sformatf("ERLE %.2f dB, target 40 dB", erle_db));
  end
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

// The figure is the one at the echo subtraction. The slicer input adds the AGC output's rounding to a
// whole LSB (5/64 LSB^2 at unit gain), which belongs to the receive path, so it is only reported.
task automatic echo_train_erle(output real erle_db);
  int  first;
  int  last;
  int  best_lag = 0;
  real best_power = 1.0e30;
  real power;
  real echo_power;
  real path_power;
  real estimate_power;
  real correction_power;
  real rounding_power;
  real receiver_db;
  real estimate_db;
  real rounding_db;

  last = erle_adc.size() - 32;
  first = last - ((symbols < 80000) ? int'(symbols) / 4 : 20000);
  echo_power = echo_signal_power(first, last);

  // At the echo subtraction
  path_power = echo_path_power(ERLE_RESIDUAL, first, last);
  estimate_power = echo_path_power(ERLE_ESTIMATE, first, last);
  correction_power = echo_path_power(ERLE_CORRECTION, first, last);
  erle_db = 10.0 * $log10(echo_power / path_power);
  estimate_db = 10.0 * $log10(echo_power / estimate_power);

  // Rounding of the estimate to whole SAMPLE units, 1/12 SAMPLE^2
  rounding_power = 1.0 / 192.0;
  rounding_db = 10.0 * $log10(echo_power / rounding_power);
  erle_rounding_caps = erle_db < 40.0 && 2.0 * rounding_power >= path_power;

  // On the slicer input
  for (int lag = 8; lag <= 24; lag++) begin
    power = residual_power(lag, first, last);
    if (power < best_power) begin
      best_power = power;
      best_lag   = lag;
    end
  end
  receiver_db = 10.0 * $log10(echo_power / best_power);

  write_echo_path();
  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("erle_db", $sformatf("%.2f", erle_db));
  u_recorder.note("erle_estimate_db", $sformatf("%.2f", estimate_db));
  u_recorder.note("erle_rounding_limit_db", $sformatf("%.2f", rounding_db));
  u_recorder.note("erle_receiver_db", $sformatf("%.2f", receiver_db));
  u_recorder.note("residual_lag", $sformatf("%0d", best_lag));
  u_recorder.note("echo_rms_lsb", $sformatf("%.2f", $sqrt(echo_power)));
  u_recorder.note("residual_echo_rms_lsb", $sformatf("%.4f", $sqrt(path_power)));
  $display("%s %s %s: ERLE %.2f dB at the echo subtraction", test_name, u_line.profile_name,
           role_master ? "master" : "slave", erle_db);
  $display("  echo %.2f LSB rms, residual echo %.3f LSB rms, estimate alone %.2f dB",
           $sqrt(echo_power), $sqrt(path_power), estimate_db);
  $display("  wander and offset corrections %.3f LSB rms, estimate rounding alone %.2f dB",
           $sqrt(correction_power), rounding_db);
  $display("  receiver: ERLE %.2f dB on the slicer input, %.3f LSB rms at lag %0d", receiver_db,
           $sqrt(best_power), best_lag);
  if (erle_rounding_caps) $display("  ERLE %.2f dB is %s", erle_db, ErleRoundingNote);
endtask

// Corner cases: echo taps after training, long far-end runs, ADC clipping while the AGC settles
string corner_target = "test-top-corner";
string corner_misses[$];

task automatic corner_figure(input string name, input real value, input string unit,
                             input string target, input bit passed);
  $display("  %-36s %10.2f %-4s target %-22s %-4s [make %s]", name, value, unit, target,
           passed ? "ok" : "MISS", corner_target);
  u_recorder.note(name, $sformatf("%.3f", value));
  if (!passed)
    corner_misses.push_back($sformatf("%s %.2f %s, target %s", name, value, unit, target));
endtask

task automatic corner_finish();
  if (corner_misses.size() == 0) return;
  note_cover();
  u_recorder.write_summary();
  fail(join_checks(corner_misses));
endtask

function automatic real ratio_db(input real numerator, input real denominator);
  if (denominator <= 0.0) return 99.0;
  if (numerator <= 0.0) return -99.0;
  return 10.0 * $log10(numerator / denominator);
endfunction

task automatic read_counter(input cnt_e index, output int value);
  logic [31:0] word;
  apb_read(REG_CNT_BASE + 12'(4 * int'(index)), word);
  value = int'(word[15:0]);
endtask

// Echo taps after training
// The applied echo of tap k is the response at lag B + k through the coupling high-pass, the way
// the line model builds it (transmit at edge t+1, ADC two cycles late). The slave samples the echo
// at the clock edge, the master at its code.
task automatic applied_echo_taps(output real applied[EC_TAPS]);
  int length = EC_TAPS + scenario_bulk + 4;
  int phase = role_master ? scenario_pi_code : 0;
  real lowpass = 0.0;
  real impulse;
  real filtered[];
  filtered = new[length];
  for (int lag = 0; lag < length; lag++) begin
    impulse = 0.0;
    if (lag >= 3 && (lag - 3) * TicksPerUi + phase < u_line.echo_points)
      impulse = u_line.echo_resp[(lag-3)*TicksPerUi+phase];
    lowpass += u_line.hp_alpha * (impulse - lowpass);
    filtered[lag] = (impulse - lowpass) * 512.0;
  end
  for (int k = 0; k < EC_TAPS; k++) applied[k] = filtered[scenario_bulk+k];
endtask

task automatic test_echo_taps();
  logic [31:0] words[EC_TAPS];
  logic [31:0] tail_word;
  real taps[EC_TAPS];
  real applied[EC_TAPS];
  real error_energy = 0.0;
  real echo_energy = 0.0;
  real tap_error_db;
  real erle_db;
  longint snap_line;
  int worst = 0;
  int fd;

  void'($value$plusargs("target=%s", corner_target));
  echo_train_run();
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  snap_line = u_recorder.adc_lines;
  for (int k = 0; k < EC_TAPS; k++) apb_read(REG_EC_COEF_BASE + 12'(4 * k), words[k]);
  apb_read(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), tail_word);

  // Tail gain g after the 80 taps, as the model's echo-taps reads it
  fd = $fopen({out_folder, "ec_taps.txt"}, "w");
  if (fd == 0) fail($sformatf("cannot write ec_taps.txt in %s", out_folder));
  $fwrite(fd, "%0d", snap_line);
  foreach (words[k]) $fwrite(fd, " %0d", $signed(words[k]));
  $fwrite(fd, " %0d\n", $signed(tail_word));
  $fclose(fd);

  // Window word to ADC LSBs: 10 fraction bits in quarter LSBs
  applied_echo_taps(applied);
  foreach (taps[k]) begin
    taps[k] = real'($signed(words[k])) / 4096.0;
    error_energy += (taps[k] - applied[k]) * (taps[k] - applied[k]);
    echo_energy += applied[k] * applied[k];
    if ((taps[k] - applied[k]) ** 2 > (taps[worst] - applied[worst]) ** 2) worst = k;
  end
  tap_error_db = ratio_db(error_energy, echo_energy);
  echo_train_erle(erle_db);

  $display(
      "echo_taps %s: snapshot at adc line %0d, largest tap error at tap %0d (%.3f against %.3f LSB)",
      u_line.profile_name, snap_line, worst, taps[worst], applied[worst]);
  u_recorder.note("worst_tap", $sformatf("%0d", worst));
  u_recorder.note("tail_gain", $sformatf("%0d", $signed(tail_word)));
  corner_figure("tail_gain_lsb", real'($signed(tail_word)) / 4096.0, "LSB", "(reported)", 1'b1);
  corner_figure("tap_error_db", tap_error_db, "dB", "<= -35 dB", tap_error_db <= -35.0);
  corner_figure("erle_db", erle_db, "dB", ">= 40 dB", erle_db >= 40.0);
  corner_finish();
endtask

// Long same-symbol runs from the far end
// Runs go into random data with gaps long enough for the coupling high-pass of the slowest profile
// to settle, so every run starts from a quiet baseline.
localparam int WanderGap = 3000;
localparam int WanderBlock = 256;
int wander_runs[12] = '{50, 64, 100, 200, 256, 500, 50, 64, 100, 200, 256, 500};

int wander_err[$];
int wander_decision[$];
bit wander_on = 1'b0;

always @(posedge clk) begin
  if (wander_on && u_dut.err_bus.valid) begin
    wander_err.push_back(int'(u_dut.err_bus.error));
    wander_decision.push_back(from_sym(u_dut.err_bus.decision));
  end
end

task automatic far_run(input int length);
  longint start;
  u_line.run_left = 0;
  u_line.far_run_length = length;
  start = u_line.far_count;
  while (u_line.far_count < start + longint'(length)) @(posedge clk);
  u_line.far_run_length = 0;
endtask

task automatic test_wander_runs();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;
  int offset_dwell[GEAR_COUNT] = '{16384, 8192, 16384, 0};
  int err_first;
  int far_first;
  int run_length;
  int longest = 0;
  int long_runs = 0;
  int sat_fe;
  real bw_peak = 0.0;
  real bw_now;
  real block_snr;
  real worst_block = 99.0;
  real signal_energy;
  real error_energy;
  longint cycles_before;

  scenario_line("wander_runs");

  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);

  // Offset and slicer wander settle on the fast gears
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  modes[LOOP_BW] = MODE_TRACK;
  step_gears(modes, offset_dwell);
  apb_write(REG_CNT_CLEAR, 32'hFFF);

  u_recorder.start(out_folder, scenario_level);
  u_monitor.start();
  cycles_before = edge_count;
  err_first = wander_err.size();
  far_first = u_monitor.far_symbols.size();
  wander_on = 1'b1;
  foreach (wander_runs[i]) begin
    wait_cycles(WanderGap);
    far_run(wander_runs[i]);
    apb_read(REG_BW, word);
    bw_now = real'($signed(word)) / 1024.0;
    if (bw_now > bw_peak) bw_peak = bw_now;
    if (-bw_now > bw_peak) bw_peak = -bw_now;
  end
  wait_cycles(WanderGap);
  wander_on = 1'b0;
  u_recorder.stop();
  u_monitor.stop();
  u_monitor.write_files(out_folder);
  read_counter(CNT_SAT_FE, sat_fe);

  // Runs the far end really sent, from its own symbol record
  run_length = 0;
  for (int n = far_first + 1; n < u_monitor.far_symbols.size(); n++) begin
    if (u_monitor.far_symbols[n] != 0 && u_monitor.far_symbols[n] == u_monitor.far_symbols[n-1])
      run_length++;
    else run_length = 0;
    if (run_length + 1 > longest) longest = run_length + 1;
    if (run_length + 1 == 50) long_runs++;
  end

  // Slicer SNR in blocks of the error bus, the worst block holds a run
  for (
      int first = err_first; first + WanderBlock <= wander_err.size(); first += WanderBlock / 2
  ) begin
    signal_energy = 0.0;
    error_energy  = 0.0;
    for (int n = first; n < first + WanderBlock; n++) begin
      signal_energy += real'(scenario_level * scenario_level * wander_decision[n] * wander_decision[n]);
      error_energy += real'(wander_err[n]) * real'(wander_err[n]);
    end
    block_snr = ratio_db(signal_energy, error_energy);
    if (block_snr < worst_block) worst_block = block_snr;
  end

  note_link_figures();
  $display(
      "wander_runs %s: %0d runs of 50 or more (longest %0d), %0d symbols in %0d cycles, lag %0d",
      u_line.profile_name, long_runs, longest, u_monitor.checked, edge_count - cycles_before,
      u_monitor.lag);
  corner_figure("run_symbol_errors", real'(u_monitor.errors), "", "0", u_monitor.errors == 0);
  corner_figure("slicer_snr_db", u_recorder.snr_db(), "dB", ">= 21 dB",
                u_recorder.snr_db() >= 21.0);
  corner_figure("worst_block_snr_db", worst_block, "dB", ">= 21 dB (256 symbols)",
                worst_block >= 21.0);
  corner_figure("longest_run", real'(longest), "sym", ">= 500", longest >= 500);
  corner_figure("bw_peak_z", bw_peak, "Z", "(reported)", 1'b1);
  corner_figure("cnt_sat_fe", real'(sat_fe), "", "(reported)", 1'b1);
  if (!u_monitor.aligned) corner_misses.push_back("receive stream never aligned");
  if (u_monitor.realigns != 0)
    corner_misses.push_back($sformatf("monitor realigned %0d times", u_monitor.realigns));
  corner_finish();
endtask

// ADC clipping while the AGC settles
// The AFE gain scales everything ahead of the ADC (far end, echo and crosstalk). The counter counts
// full-scale codes on adc_data, which is what the front end flags, so we count those as well.
localparam real ClipAfeGain = 2.5;

longint clip_codes = 0;
longint clip_codes_recent = 0;
bit clip_counting = 1'b0;

always @(posedge clk) begin
  if (clip_counting && rst_n && ($signed(adc_data) == 511 || $signed(adc_data) == -512)) begin
    clip_codes++;
    clip_codes_recent++;
  end
end

task automatic set_afe_gain(input real gain, input real previous);
  for (int i = 0; i < u_line.fe_resp.size(); i++)
    u_line.fe_resp[i] = u_line.fe_resp[i] * gain / previous;
  for (int i = 0; i < u_line.echo_resp.size(); i++)
    u_line.echo_resp[i] = u_line.echo_resp[i] * gain / previous;
  u_line.xtalk_rms = u_line.xtalk_rms * gain / previous;
endtask

task automatic test_agc_clip();
  loop_mode_e modes[NUM_LOOPS];
  int offset_dwell[GEAR_COUNT] = '{16384, 8192, 16384, 0};
  int recover_dwell[GEAR_COUNT] = '{2048, 4096, 8192, 0};
  logic [31:0] word;
  int clip_count;
  int clip_later;
  int sat_fe;
  real gain_clipped;
  real gain_blind;
  real gain_final;
  real gain_error;
  longint line_clips_before;

  scenario_line("agc_clip");

  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  step_gears(modes, offset_dwell);

  // Clipping with the blind AGC from its initial gain
  apb_write(REG_CNT_CLEAR, 32'hFFF);
  clip_counting = 1'b1;
  line_clips_before = u_line.clip_count;
  set_afe_gain(ClipAfeGain, 1.0);
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, AGC_GAIN_INIT_DEF));
  apb_write(REG_FORCE_AGC, force_agc_word(1'b0, AGC_GAIN_INIT_DEF));
  modes[LOOP_AGC] = MODE_TRAIN;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(16384);
  apb_read(REG_AGC_GAIN, word);
  gain_clipped = real'(word[AGC_GAIN_W-1:0]) / 1024.0;

  // AFE gain back to nominal, blind AGC settles, then decision-directed
  set_afe_gain(1.0, ClipAfeGain);
  wait_cycles(8192);
  apb_read(REG_AGC_GAIN, word);
  gain_blind = real'(word[AGC_GAIN_W-1:0]) / 1024.0;
  modes[LOOP_AGC] = MODE_TRACK;
  modes[LOOP_BW] = MODE_TRACK;
  step_gears(modes, recover_dwell);

  clip_codes_recent = 0;
  u_recorder.start(out_folder, scenario_level);
  u_monitor.start();
  wait_cycles(symbols);
  u_recorder.stop();
  u_monitor.stop();
  u_monitor.write_files(out_folder);

  apb_read(REG_AGC_GAIN, word);
  gain_final = real'(word[AGC_GAIN_W-1:0]) / 1024.0;
  gain_error = 100.0 * (gain_final * 1024.0 / real'(scenario_agc_gain) - 1.0);

  // Counter against the testbench's count, then it must hold with no clipping
  read_counter(CNT_ADC_CLIP, clip_count);
  clip_counting = 1'b0;
  wait_cycles(1000);
  read_counter(CNT_ADC_CLIP, clip_later);
  read_counter(CNT_SAT_FE, sat_fe);

  note_link_figures();
  u_recorder.note("gain_clipped", $sformatf("%.4f", gain_clipped));
  u_recorder.note("gain_blind", $sformatf("%.4f", gain_blind));
  u_recorder.note("line_clips", $sformatf("%0d", u_line.clip_count - line_clips_before));
  $display(
      "agc_clip %s: AFE gain %.1f, AGC gain %.3f while clipping, %.3f blind, %.3f final (scenario %.3f)",
      u_line.profile_name, ClipAfeGain, gain_clipped, gain_blind, gain_final,
      real'(scenario_agc_gain) / 1024.0);
  $display("agc_clip %s: %0d full-scale codes, %0d line-model clips, %0d symbols, lag %0d",
           u_line.profile_name, clip_codes, u_line.clip_count - line_clips_before,
           u_monitor.checked, u_monitor.lag);
  corner_figure("tb_full_scale_codes", real'(clip_codes), "", "> 0 and < 65535",
                clip_codes > 0 && clip_codes < 65535);
  corner_figure("cnt_adc_clip", real'(clip_count), "", $sformatf("= %0d (testbench)", clip_codes),
                longint'(clip_count) == clip_codes);
  corner_figure("cnt_adc_clip_after_1000", real'(clip_later), "", $sformatf(
                "= %0d (holds)", clip_count), clip_later == clip_count);
  corner_figure("clips_in_record", real'(clip_codes_recent), "", "0", clip_codes_recent == 0);
  corner_figure("agc_gain_error_pct", gain_error, "%", "within +/-3 %",
                gain_error <= 3.0 && gain_error >= -3.0);
  corner_figure("record_symbol_errors", real'(u_monitor.errors), "", "0", u_monitor.errors == 0);
  corner_figure("slicer_snr_db", u_recorder.snr_db(), "dB", ">= 21 dB",
                u_recorder.snr_db() >= 21.0);
  corner_figure("cnt_sat_fe", real'(sat_fe), "", "(reported)", 1'b1);
  if (!u_monitor.aligned) corner_misses.push_back("receive stream never aligned");
  corner_finish();
endtask

task automatic test_corner(input string name);
  case (name)
    "echo_taps": test_echo_taps();
    "wander_runs": test_wander_runs();
    default: test_agc_clip();
  endcase
endtask

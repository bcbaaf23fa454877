// Echo canceller leakage in full-duplex tracking: ERLE, slicer SNR and coefficient snapshots
localparam longint LeakLinkTimeout = 400000;
localparam longint LeakSettle = 2000;
localparam longint LeakErleWindow = 20000;
localparam int LeakErleTail = 32;
localparam real LeakErleTarget = 40.0;
localparam real LeakSnrTarget = 21.0;
localparam real LeakFreqLsbPpm = 1.0e6 / 2147483648.0;
// A slave's code never steps against a FREQ this large, and stands for a far end this close to FREQ
localparam longint LeakOneWayFreq = 65536;
localparam real LeakStillPpm = 0.01;

string leak_target = "test-top-leak";
string leak_misses[$];
int leak_snapshots = 0;
longint leak_steps_up = 0;
longint leak_steps_down = 0;
logic [PI_W-1:0] leak_code_before = '0;

// Code steps over the record by direction, one step per clock at most
always @(posedge clk) begin
  if (steady_recording && pi_code != leak_code_before) begin
    if (PI_W'(pi_code - leak_code_before) == PI_W'(1)) leak_steps_up++;
    else leak_steps_down++;
  end
  leak_code_before = pi_code;
end

task automatic leak_figure(input string name, input string value, input string target,
                           input bit passed);
  $display("  %-36s %14s  target %-22s %-4s [make %s]", name, value, target,
           passed ? "ok" : "MISS", leak_target);
  u_recorder.note(name, value);
  if (!passed) leak_misses.push_back($sformatf("%s %s, target %s", name, value, target));
endtask

// One line of ec_taps.txt: the adc.txt line of the request, the 80 taps and the tail gain
task automatic leak_snapshot(input int fd);
  logic [31:0] word;
  logic [31:0] sequence_before;
  logic [31:0] sequence_after;
  longint line;

  line = u_recorder.adc_lines;
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  apb_read(REG_SNAP_STATUS, sequence_before);
  if (!sequence_before[SNAP_STATUS_VALID]) fail("SNAP_STATUS.VALID low after a snapshot");
  $fwrite(fd, "%0d", line);
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), word);
    $fwrite(fd, " %0d", $signed(word));
  end
  apb_read(REG_EC_COEF_BASE + APB_ADDR_W'(4 * EC_TAIL_INDEX), word);
  $fwrite(fd, " %0d\n", $signed(word));
  apb_read(REG_SNAP_STATUS, sequence_after);
  if (sequence_after != sequence_before)
    fail($sformatf(
         "snapshot sequence moved from %0d to %0d while the words were read",
         sequence_before[SNAP_SEQ_W-1:0],
         sequence_after[SNAP_SEQ_W-1:0]
         ));
  leak_snapshots++;
endtask

task automatic test_leak();
  string role = "slave";
  real fe_offset = 0.37;
  real ppm = 0.0;
  logic [31:0] leak_word = 32'h0100_0008;
  longint snap_interval = 10000;
  longint start;
  longint link_time;
  longint next_snapshot;
  int fd;
  int first;
  int last;
  real echo_power;
  real path_power;
  real erle_db;
  real ser;
  logic [31:0] word;
  longint freq_start;
  longint freq_end;
  longint steps_against;
  real far_missed_ppm;

  void'($value$plusargs("role=%s", role));
  void'($value$plusargs("target=%s", leak_target));
  void'($value$plusargs("fe_offset=%f", fe_offset));
  void'($value$plusargs("ppm=%f", ppm));
  void'($value$plusargs("leak=%h", leak_word));
  void'($value$plusargs("snap_interval=%d", snap_interval));
  if (profile_path.len() == 0) fail("leak needs +profile=");
  if (role != "master" && role != "slave") fail($sformatf("unknown role %s", role));
  if (symbols < LeakErleWindow + LeakErleTail + 1000)
    fail("leak needs more symbols than the ERLE window");
  u_line.load_profile(profile_path);
  u_line.fe_offset_ui = fe_offset;
  role_master = (role == "master");
  u_line.ppm = role_master ? 0.0 : ppm;
  u_phy.set_windows(30000, 40000, 30000, 30000);

  // Automatic start-up with the leakage off, as after reset
  apply_reset();
  program_ec_tail();
  u_phy.start_training();
  start = edge_count;
  while (!link_ok && edge_count - start < LeakLinkTimeout) @(posedge clk);
  if (!link_ok) begin
    u_recorder.write_summary();
    fail($sformatf("no link_ok within %0d symbols of the start of window 1", LeakLinkTimeout));
  end
  link_time = edge_count - u_phy.window1_start;
  wait_cycles(LeakSettle);
  if (!link_ok) fail($sformatf("link_ok fell within %0d symbols of rising", LeakSettle));

  // Leakage on in full-duplex tracking, then the record starts
  apb_write(REG_EC_LEAK, leak_word);
  apb_read_expect(REG_EC_LEAK, leak_word);
  u_recorder.note("ec_leak_word", $sformatf("0x%08h", leak_word));
  u_recorder.start(out_folder, int'(SLICER_LEVEL_DEF));
  u_monitor.start();
  erle_on = 1'b1;
  steady_recording = 1'b1;
  steady_write_start();
  fd = $fopen({out_folder, "ec_taps.txt"}, "w");
  if (fd == 0) fail($sformatf("cannot write ec_taps.txt in %s", out_folder));
  leak_snapshot(fd);
  apb_read(REG_FREQ, word);
  freq_start = longint'($signed(word));

  // Taps and tail gain every snap_interval symbols, and once more at the end
  next_snapshot = snap_interval;
  while (u_recorder.adc_lines < symbols) begin
    @(posedge clk);
    if (u_recorder.adc_lines >= next_snapshot && u_recorder.adc_lines < symbols - 1000) begin
      leak_snapshot(fd);
      next_snapshot += snap_interval;
    end
  end
  leak_snapshot(fd);
  $fclose(fd);
  apb_read(REG_FREQ, word);
  freq_end = longint'($signed(word));
  steady_recording = 1'b0;
  erle_on = 1'b0;
  u_recorder.stop();
  u_monitor.stop();

  // ERLE at the echo subtraction over the last window, as the echo tests take it
  last = erle_adc.size() - LeakErleTail;
  first = last - int'(LeakErleWindow);
  echo_power = echo_signal_power(first, last);
  path_power = echo_path_power(ERLE_RESIDUAL, first, last);
  erle_db = 10.0 * $log10(echo_power / path_power);
  write_echo_path();

  ser = (u_monitor.checked > 0) ? real'(u_monitor.errors) / real'(u_monitor.checked) : 1.0;
  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("role", role);
  u_recorder.note("ppm", $sformatf("%.1f", u_line.ppm));
  u_recorder.note("snr_db", $sformatf("%.2f", u_recorder.snr_db()));
  $display(
      "%s: %s %s at %.0f ppm, EC_LEAK 0x%08h, link_ok %0d symbols after window 1, %0d snapshots",
      test_name, u_line.profile_name, role, u_line.ppm, leak_word, link_time, leak_snapshots);
  leak_figure("link_ok_falls", $sformatf("%0d", steady_falls), "0", steady_falls == 0);
  leak_figure("erle_db", $sformatf("%.2f", erle_db), ">= 40 dB", erle_db >= LeakErleTarget);
  leak_figure("slicer_snr_db", $sformatf("%.2f", u_recorder.snr_db()), ">= 21 dB",
              u_recorder.snr_db() >= LeakSnrTarget);
  leak_figure("symbol_error_rate", $sformatf("%.2e", ser), "(reported)", 1'b1);
  leak_figure("residual_echo_rms_lsb", $sformatf("%.4f", $sqrt(path_power)), "(reported)", 1'b1);
  leak_figure("pi_code_moves", $sformatf("%0d", steady_code_moves), "(reported)", 1'b1);
  leak_figure("pi_code_net_steps", $sformatf("%0d", leak_steps_up - leak_steps_down), "(reported)",
              1'b1);
  leak_figure("pi_code_steps_needed", $sformatf(
              "%.0f", -u_line.ppm * 1.0e-6 * real'(PI_STEPS) * real'(symbols)), "(reported)", 1'b1);
  leak_figure("freq_ppm", $sformatf("%.4f", real'(freq_start) * LeakFreqLsbPpm), "(reported)",
              1'b1);
  leak_figure("freq_change_ppm", $sformatf("%.4f", real'(freq_end - freq_start) * LeakFreqLsbPpm),
              "(reported)", 1'b1);

  // Code rules of full-duplex tracking
  far_missed_ppm = u_line.ppm + real'(freq_start) * LeakFreqLsbPpm;
  if (!role_master && (freq_start >= LeakOneWayFreq || freq_start <= -LeakOneWayFreq)) begin
    steps_against = (freq_start > 0) ? leak_steps_down : leak_steps_up;
    leak_figure("pi_code_steps_against_freq", $sformatf("%0d", steps_against), "0",
                steps_against == 0);
  end else if (role_master || (far_missed_ppm <= LeakStillPpm && far_missed_ppm >= -LeakStillPpm)) begin
    leak_figure("pi_code_moves_far_end_still", $sformatf("%0d", steady_code_moves), "0",
                steady_code_moves == 0);
  end
  if (!u_monitor.aligned) leak_misses.push_back("receive stream never aligned");

  if (leak_misses.size() != 0) begin
    note_cover();
    u_recorder.write_summary();
    fail(join_checks(leak_misses));
  end
endtask

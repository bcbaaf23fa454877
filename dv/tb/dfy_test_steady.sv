// Full-duplex steady state after the automatic start-up
localparam longint SteadyLinkTimeout = 400000;
localparam longint SteadySettle = 2000;
localparam real SteadySnrTarget = 21.0;
localparam real SteadySerTarget = 1.0e-5;

string steady_target = "test-top-steady";
string steady_misses[$];
bit steady_recording = 1'b0;
longint steady_falls = 0;
longint steady_code_moves = 0;
logic steady_link_before = 1'b0;
logic [PI_W-1:0] steady_code_before = '0;

always @(posedge clk) begin
  if (steady_recording) begin
    if (!link_ok && steady_link_before) steady_falls++;
    if (pi_code != steady_code_before) steady_code_moves++;
  end
  steady_link_before = link_ok;
  steady_code_before = pi_code;
end

task automatic steady_figure(input string name, input string value, input string target,
                             input bit passed);
  $display("  %-36s %14s  target %-22s %-4s [make %s]", name, value, target,
           passed ? "ok" : "MISS", steady_target);
  u_recorder.note(name, value);
  if (!passed) steady_misses.push_back($sformatf("%s %s, target %s", name, value, target));
endtask

// RTL state at the start of the record for the model's start (start.txt)
task automatic steady_write_start();
  logic [31:0] word;
  longint line;
  int fd;
  line = u_recorder.adc_lines;
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  fd = $fopen({out_folder, "start.txt"}, "w");
  if (fd == 0) fail($sformatf("cannot write start.txt in %s", out_folder));
  $fdisplay(fd, "line %0d", line);
  $fwrite(fd, "ec");
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * k), word);
    $fwrite(fd, " %0d", $signed(word));
  end
  apb_read(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), word);
  $fwrite(fd, " %0d\nffe", $signed(word));
  for (int k = 0; k < FFE_TAPS; k++) begin
    apb_read(REG_FFE_COEF_BASE + 12'(4 * k), word);
    $fwrite(fd, " %0d", $signed(word));
  end
  $fwrite(fd, "\ndfe");
  for (int k = 0; k < DFE_TAPS; k++) begin
    apb_read(REG_DFE_COEF_BASE + 12'(4 * k), word);
    $fwrite(fd, " %0d", $signed(word));
  end
  $fwrite(fd, "\n");
  apb_read(REG_AGC_GAIN, word);
  $fdisplay(fd, "agc_gain %0d", $signed(word));
  apb_read(REG_OFFSET, word);
  $fdisplay(fd, "offset %0d", $signed(word));
  apb_read(REG_BW, word);
  $fdisplay(fd, "bw %0d", $signed(word));
  apb_read(REG_BW_TRAIN, word);
  $fdisplay(fd, "bw_train %0d", $signed(word));
  $fclose(fd);
endtask

task automatic test_steady();
  string role = "slave";
  real fe_offset = 0.37;
  longint start;
  longint link_time = -1;
  int link_window = -1;
  longint short_of;
  real ser;

  void'($value$plusargs("role=%s", role));
  void'($value$plusargs("target=%s", steady_target));
  void'($value$plusargs("fe_offset=%f", fe_offset));
  if (profile_path.len() == 0) fail("steady needs +profile=");
  if (role != "master" && role != "slave") fail($sformatf("unknown role %s", role));
  u_line.load_profile(profile_path);
  u_line.fe_offset_ui = fe_offset;
  role_master = (role == "master");
  u_phy.set_windows(30000, 40000, 30000, 30000);
  if (symbols < 1000000)
    $display(
        "%s: shortened run of %0d symbols, the full run of 1e6 is in make accept",
        test_name,
        symbols
    );

  // Automatic start-up on the PHY control's schedule, registers at reset apart from EC_TAIL
  apply_reset();
  program_ec_tail();
  u_phy.start_training();
  start = edge_count;
  while (!link_ok && edge_count - start < SteadyLinkTimeout) @(posedge clk);
  if (!link_ok) begin
    u_recorder.write_summary();
    fail($sformatf(
         "no link_ok within %0d symbols of the start of window 1 (%0d restarts)",
         SteadyLinkTimeout,
         u_phy.restart_count
         ));
  end
  link_time   = edge_count - u_phy.window1_start;
  link_window = int'(u_phy.state);
  wait_cycles(SteadySettle);
  if (!link_ok)
    fail($sformatf(
         "link_ok fell within %0d symbols of rising (%0d symbols after window 1, window %0d, %0d restarts)",
         SteadySettle,
         link_time,
         link_window,
         u_phy.restart_count
         ));

  // Record the full-duplex steady state
  u_recorder.start(out_folder, int'(SLICER_LEVEL_DEF));
  u_monitor.start();
  steady_recording = 1'b1;
  steady_write_start();
  wait_cycles(symbols - u_recorder.adc_lines);
  steady_recording = 1'b0;
  u_recorder.stop();
  u_monitor.stop();

  ser = (u_monitor.checked > 0) ? real'(u_monitor.errors) / real'(u_monitor.checked) : 1.0;
  short_of = symbols - u_monitor.checked;
  u_recorder.note("test", test_name);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("role", role);
  u_recorder.note("snr_db", $sformatf("%.2f", u_recorder.snr_db()));
  $display("%s: %s %s, link_ok %0d symbols after window 1, %0d symbols checked, %0d code moves",
           test_name, u_line.profile_name, role, link_time, u_monitor.checked, steady_code_moves);
  steady_figure("link_time_symbols", $sformatf("%0d", link_time), "(reported)", 1'b1);
  steady_figure("link_up_window", $sformatf("%0d", link_window), "4 (full duplex)",
                link_window == 4);
  steady_figure("link_ok_falls", $sformatf("%0d", steady_falls), "0", steady_falls == 0);
  steady_figure("symbols_checked", $sformatf("%0d", u_monitor.checked), $sformatf(
                ">= %0d", symbols - 1000), short_of <= 1000);
  steady_figure("symbol_errors", $sformatf("%0d", u_monitor.errors), "(reported)", 1'b1);
  steady_figure("symbol_error_rate", $sformatf("%.2e", ser), "< 1e-5", ser < SteadySerTarget);
  steady_figure("slicer_snr_db", $sformatf("%.2f", u_recorder.snr_db()), ">= 21 dB",
                u_recorder.snr_db() >= SteadySnrTarget);
  if (!u_monitor.aligned) steady_misses.push_back("receive stream never aligned");
  if (u_monitor.realigns != 0)
    steady_misses.push_back($sformatf("monitor realigned %0d times", u_monitor.realigns));

  if (steady_misses.size() != 0) begin
    note_cover();
    u_recorder.write_summary();
    fail(join_checks(steady_misses));
  end
endtask

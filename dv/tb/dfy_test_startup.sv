// Automatic start-up through the four training windows, link loss and retrain
localparam longint StartupTarget = 150000;
localparam longint StartupTimeout = 250000;
localparam longint LossDetectTarget = 2000;
localparam longint RelinkTimeout = 400000;
localparam real StartupSnrTarget = 21.0;
localparam int StartupPollGap = 6;
localparam int FullDuplexWindow = 4;
localparam int ErleWindow = 20000;

// Disturbances
localparam real BurstAboveFarDb = 20.0;
localparam longint BurstSymbols = 4000;
localparam longint OpenCableSymbols = 66667;
localparam real EchoStepGain = 2.0;
localparam int EchoStepShift = 16;

// Port events in edges since the start of the run
longint startup_rise = -1;
longint startup_fall = -1;
longint startup_rises = 0;
int startup_rise_window = -1;
longint startup_falls = 0;
logic startup_link_before = 1'b0;
bit startup_count_codes = 1'b0;
longint startup_code_moves = 0;
logic [PI_W-1:0] startup_code_before = '0;

always @(posedge clk) begin
  if (rst_n) begin
    if (link_ok && !startup_link_before) begin
      startup_rise = edge_count;
      startup_rise_window = int'(u_phy.state);
      startup_rises++;
    end
    if (!link_ok && startup_link_before) begin
      startup_fall = edge_count;
      startup_falls++;
    end
    if (startup_count_codes && pi_code != startup_code_before) startup_code_moves++;
  end
  startup_link_before = link_ok;
  startup_code_before = pi_code;
end

// Echo-only samples and transmit symbols for the ERLE of the snapshot taps
bit startup_erle_on = 1'b0;
real startup_echo[$];
int startup_tx[$];

always @(posedge clk) begin
  if (startup_erle_on) begin
    startup_echo.push_back(adc_echo);
    startup_tx.push_back(from_sym(tx_symbol));
  end
end

// State log from STATUS
string startup_log[$];
int startup_last_state = -1;
string startup_failures[$];

function automatic string startup_state_name(input int state);
  seq_state_e value = seq_state_e'(state);
  return value.name();
endfunction

task automatic startup_check(input bit ok, input string reason);
  if (!ok) startup_failures.push_back(reason);
endtask

task automatic startup_poll();
  logic [31:0] status;
  logic [31:0] mse;
  logic [31:0] fails;
  logic [31:0] code;
  logic [31:0] level;
  int state;
  string line;
  apb_read(REG_STATUS, status);
  state = int'(status[STATUS_STATE_LSB+:STATUS_STATE_W]);
  if (state == startup_last_state) return;
  apb_read(REG_MSE, mse);
  apb_read(REG_TRAIN_FAIL, fails);
  apb_read(REG_PI_CODE, code);
  apb_read(REG_LEVEL, level);
  line = $sformatf(
      "%0d %s (window %0d) mse %0d level %0d train_fail 0x%02h pi_code %0d link_ok %0b",
      edge_count,
      startup_state_name(
          state
      ),
      int'(u_phy.state),
      mse,
      level,
      fails,
      code,
      status[STATUS_LINK_OK]
  );
  $display("state: %s", line);
  startup_log.push_back(line);
  startup_last_state = state;
endtask

// Run for a number of cycles, polling the state. Stop early when link_ok reaches the level asked for
// (stop_level 0 or 1), when the PHY control enters window 4 (stop_level 4) or never (stop_level -1).
// The polling runs in a process of its own and the caller waits for it, so the bus still has one
// user at a time. Verilator copies a task into every call site, and this keeps the APB reads of
// the poll in one place.
longint watch_cycles = 0;
int watch_stop = -1;
longint watch_spent = 0;
bit watch_request = 1'b0;

initial begin
  longint first;
  forever begin
    wait (watch_request);
    first = edge_count;
    while (edge_count - first < watch_cycles) begin
      startup_poll();
      if (watch_stop == 1 && link_ok) break;
      if (watch_stop == 0 && !link_ok) break;
      if (watch_stop == FullDuplexWindow && int'(u_phy.state) == FullDuplexWindow) break;
      wait_cycles(longint'(StartupPollGap));
    end
    watch_spent   = edge_count - first;
    watch_request = 1'b0;
  end
end

task automatic startup_watch(input longint cycles, input int stop_level, output longint spent);
  watch_cycles  = cycles;
  watch_stop    = stop_level;
  watch_request = 1'b1;
  wait (!watch_request);
  spent = watch_spent;
endtask

task automatic startup_read_counter(input cnt_e index, output int value);
  logic [31:0] word;
  apb_read(REG_CNT_BASE + 12'(4 * int'(index)), word);
  value = int'(word[CNT_W-1:0]);
endtask

// Far-end power at the ADC, PAM3 on the peak phase of the response
function automatic real startup_far_rms();
  real power = 0.0;
  int  phase = u_line.fe_peak_tick % TicksPerUi;
  for (int tick = phase; tick < u_line.fe_points; tick += TicksPerUi)
  power += u_line.fe_resp[tick] * u_line.fe_resp[tick];
  return $sqrt(power * 2.0 / 3.0);
endfunction

// ERLE of the echo taps and the tail section in a snapshot against the echo the line model
// applied, over the last ErleWindow recorded cycles, at the best of a few alignments around the
// documented one
task automatic startup_erle(output real erle_db, output int best_offset,
                            input int window = ErleWindow);
  logic [31:0] word;
  real taps[EC_TAPS];
  real tail_gain;
  real pole;
  real tail[];
  logic error;
  int span = EC_TAPS;
  int lag;
  int bulk;
  int last;
  int first;
  real echo_mean = 0.0;
  real echo_power = 0.0;
  real best = 1.0e30;
  real sum;
  real square;
  real value;
  real estimate;

  apb_read(REG_EC_CFG, word);
  bulk = int'(word[EC_CFG_BULK_LSB+:EC_BULK_W]);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  startup_erle_on = 1'b0;
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * k), word);
    taps[k] = real'($signed(word)) / 4096.0;
  end
  apb.transfer(REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), 1'b0, '0, word, error);
  tail_gain = error ? 0.0 : real'($signed(word)) / 4096.0;
  apb.transfer(REG_EC_TAIL, 1'b0, '0, word, error);
  pole  = error ? 0.0 : startup_tail_pole(word);

  last  = startup_echo.size() - 8;
  first = last - window;
  if (first < bulk + span + 4) fail($sformatf("ERLE record of %0d cycles is too short", last));
  for (int c = first; c < last; c++) echo_mean += startup_echo[c];
  echo_mean /= real'(window);
  for (int c = first; c < last; c++)
    echo_power += (startup_echo[c] - echo_mean) * (startup_echo[c] - echo_mean);
  echo_power /= real'(window);

  // Tail state u[c] = a u[c-1] + s[c - B - TAPS], run over the whole record
  tail = new[startup_echo.size()];
  best_offset = 0;
  for (int offset = -3; offset <= 3; offset++) begin
    sum = 0.0;
    square = 0.0;
    foreach (tail[c]) begin
      lag = c - bulk - span - offset;
      tail[c] = (c > 0) ? pole * tail[c-1] : 0.0;
      if (lag >= 0) tail[c] = tail[c] + real'(startup_tx[lag]);
    end
    for (int c = first; c < last; c++) begin
      estimate = tail_gain * tail[c];
      for (int k = 0; k < EC_TAPS; k++)
      if (startup_tx[c-bulk-k-offset] != 0) estimate += taps[k] * startup_tx[c-bulk-k-offset];
      value = startup_echo[c] - estimate;
      sum += value;
      square += value * value;
    end
    value = square / window - (sum / window) * (sum / window);
    if (value < best) begin
      best = value;
      best_offset = offset;
    end
  end
  erle_db = 10.0 * $log10(echo_power / best);
  startup_dump_erle(taps, bulk);
  $display("ERLE %.2f dB at offset %0d, tail gain %.4f, pole %.6f", erle_db, best_offset,
           tail_gain, pole);
endtask

// Line model and PHY control for a cold start, then reset, EC_TAIL and the start of the schedule
// A test that places the far end against the model's lock point sets startup_fe_offset first
real startup_fe_offset = -1.0;

task automatic startup_begin();
  real fe_offset = 0.37;
  real ppm = 0.0;
  longint windows[3] = '{30000, 40000, 30000};

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  void'($value$plusargs("ppm=%f", ppm));
  void'($value$plusargs("fe_offset=%f", fe_offset));
  if (startup_fe_offset >= 0.0) fe_offset = startup_fe_offset;
  void'($value$plusargs("window1=%d", windows[0]));
  void'($value$plusargs("window2=%d", windows[1]));
  void'($value$plusargs("window3=%d", windows[2]));
  u_line.load_profile(profile_path);
  u_line.fe_offset_ui = fe_offset;
  u_line.ppm = role_master ? 0.0 : ppm;
  u_phy.set_windows(windows[0], windows[1], windows[2], 30000);
  $display("%s: %s %s at %.0f ppm, far phase %.2f UI, windows %0d %0d %0d", test,
           u_line.profile_name, role_master ? "master" : "slave", u_line.ppm, fe_offset,
           windows[0], windows[1], windows[2]);

  apply_reset();
  startup_program_tail();
  u_phy.start_training();
endtask

// Cold start up to full duplex, with the start-up checks of every test that needs a link. The
// link time counts from the start of window 1 and is -1 when link_ok never rose.
task automatic startup_link_up(input string target, output longint link_time);
  longint spent;
  startup_begin();
  startup_watch(StartupTimeout, 1, spent);
  link_time = link_ok ? edge_count - u_phy.window1_start : -1;
  startup_figure(target, "link_time_symbols", $sformatf("%0d", link_time), "<= 150000",
                 link_time >= 0 && link_time <= StartupTarget);
  startup_check(link_time >= 0, $sformatf("no link_ok within %0d cycles", StartupTimeout));
  startup_check(link_time <= StartupTarget, $sformatf(
                "link_ok %0d symbols after window 1 started, target %0d", link_time, StartupTarget
                ));
  startup_check_window(target);
  if (link_time >= 0) startup_full_duplex();
endtask

// EC_TAIL from the profile's coupling corner, as software programs it after reset
// A register bank without EC_TAIL answers with pslverr. That is recorded as a failure and the run
// goes on, so that every other figure is still measured.
task automatic startup_program_tail();
  logic [31:0] word;
  logic [31:0] value;
  logic error;
  word = ec_tail_word(u_line.hp_corner_hz);
  apb.transfer(REG_EC_TAIL, 1'b1, word, value, error);
  startup_check(!error, $sformatf("EC_TAIL write 0x%08h got pslverr", word));
  apb.transfer(REG_EC_TAIL, 1'b0, '0, value, error);
  startup_check(!error && value == word, $sformatf(
                "EC_TAIL reads 0x%08h (pslverr %0b), written 0x%08h", value, error, word));
  $display("EC_TAIL 0x%08h for the %.0f Hz corner, reads 0x%08h", word, u_line.hp_corner_hz, value);
endtask

// Pole of the tail section from an EC_TAIL word
function automatic real startup_tail_pole(input logic [31:0] word);
  int  k1 = int'(word[EC_TAIL_K1_LSB+:EC_TAIL_K1_W]);
  int  k2 = int'(word[EC_TAIL_K2_LSB+:EC_TAIL_K2_W]);
  real pole;
  if (k1 == 0) return 0.0;
  pole = 1.0 - 2.0 ** (-k1);
  if (k2 != 0 && k2 > k1) pole = word[EC_TAIL_ADD] ? pole + 2.0 ** (-k2) : pole - 2.0 ** (-k2);
  return pole;
endfunction

// Steady state with the PCS monitor and the error bus; the link must stay up
task automatic startup_steady(input longint count, input bit with_erle, output real snr_db,
                              output longint errors, output longint checked);
  longint spent;
  longint falls_before = startup_falls;
  u_recorder.start(out_folder, int'(SLICER_LEVEL_DEF));
  u_monitor.start();
  startup_echo.delete();
  startup_tx.delete();
  startup_erle_on = with_erle;
  startup_code_moves = 0;
  startup_count_codes = 1'b1;
  startup_watch(count, -1, spent);
  startup_count_codes = 1'b0;
  u_recorder.stop();
  u_monitor.stop();
  snr_db  = u_recorder.snr_db();
  errors  = u_monitor.errors;
  checked = u_monitor.checked;
  startup_check(startup_falls == falls_before, $sformatf(
                "link_ok fell %0d times in the steady state", startup_falls - falls_before));
endtask

// The link may only come up in full duplex, with both transmitters on
task automatic startup_check_window(input string target);
  startup_figure(target, "link_up_window", $sformatf("%0d", startup_rise_window), "4",
                 startup_rise_window == FullDuplexWindow);
  startup_check(startup_rise_window == FullDuplexWindow || startup_rise_window < 0, $sformatf(
                "link_ok rose in window %0d, before full duplex", startup_rise_window));
endtask

// Disturbances and steady states run in window 4
task automatic startup_full_duplex();
  longint spent;
  startup_watch(StartupTimeout, FullDuplexWindow, spent);
  startup_watch(2000, -1, spent);
endtask

// Echo taps and the recorded echo for an offline least-squares bound
task automatic startup_dump_erle(input real taps[EC_TAPS], input int bulk);
  int fd;
  fd = $fopen({out_folder, "erle.txt"}, "w");
  $fdisplay(fd, "bulk %0d", bulk);
  for (int k = 0; k < EC_TAPS; k++) $fdisplay(fd, "tap %.6f", taps[k]);
  foreach (startup_echo[c]) $fdisplay(fd, "%0d %.6f", startup_tx[c], startup_echo[c]);
  $fclose(fd);
endtask

task automatic startup_report(input string target);
  u_recorder.note("test", test);
  u_recorder.note("profile", u_line.profile_name);
  u_recorder.note("role", role_master ? string'("master") : string'("slave"));
  u_recorder.note("ppm", $sformatf("%.1f", u_line.ppm));
  u_recorder.note("seed", $sformatf("%0d", seed));
  u_recorder.note("failures", $sformatf("%0d", startup_failures.size()));
  $display("state sequence (%0d entries) of %s, make target %s:", startup_log.size(), test_name,
           target);
  foreach (startup_log[i]) $display("  %s", startup_log[i]);
  if (startup_failures.size() != 0) begin
    note_cover();
    u_recorder.write_summary();
    fail(join_checks(startup_failures));
  end
endtask

task automatic startup_figure(input string target, input string name, input string value,
                              input string goal, input bit ok);
  $display("figure %-28s %14s  target %-14s %s  (%s)", name, value, goal, ok ? "met" : "MISSED",
           target);
  u_recorder.note(name, value);
endtask

localparam real FreqLsbPpm = 1.0e6 / 2147483648.0;
localparam longint FreqPollGap = 500;

// FREQ is the local clock's phase advance, so a far end at +p ppm is tracked at -p / (1 + p 1e-6)
function automatic real startup_far_freq_ppm();
  return -u_line.ppm / (1.0 + u_line.ppm * 1.0e-6);
endfunction

// Watch for a number of cycles and read FREQ every FreqPollGap cycles, keeping the worst distance
// from the far end's frequency
task automatic startup_watch_freq(input longint cycles, output real worst_ppm, output real last_ppm,
                                  output int reads);
  longint spent;
  longint left = cycles;
  logic [31:0] word;
  real error;
  worst_ppm = 0.0;
  last_ppm = 0.0;
  reads = 0;
  while (left > 0) begin
    startup_watch(left < FreqPollGap ? left : FreqPollGap, -1, spent);
    left -= (left < FreqPollGap) ? left : FreqPollGap;
    apb_read(REG_FREQ, word);
    last_ppm = real'($signed(word)) * FreqLsbPpm;
    error = last_ppm - startup_far_freq_ppm();
    if (error < 0.0) error = -error;
    if (error > worst_ppm) worst_ppm = error;
    reads++;
  end
endtask

task automatic startup_report_freq(input string target, input string name);
  logic [31:0] word;
  apb_read(REG_FREQ, word);
  startup_figure(target, name, $sformatf("%.3f", real'($signed(word)) * FreqLsbPpm), $sformatf(
                 "reported, far end %.3f", startup_far_freq_ppm()), 1'b1);
endtask

// Check of the frequency after a relink, when +freq_tolerance= gives the allowed error in ppm
task automatic startup_check_freq(input string target, input real worst_ppm, input real last_ppm,
                                  input int reads);
  real tolerance;
  if (!$value$plusargs("freq_tolerance=%f", tolerance)) return;
  startup_figure(target, "freq_after_relink_ppm", $sformatf("%.3f", last_ppm), $sformatf(
                 "%.3f", startup_far_freq_ppm()), reads > 0);
  startup_figure(target, "freq_error_ppm", $sformatf("%.3f", worst_ppm), $sformatf(
                 "<= %.3f", tolerance), reads > 0 && worst_ppm <= tolerance);
  startup_check(reads > 0, "FREQ never read after the relink");
  startup_check(worst_ppm <= tolerance, $sformatf(
                "FREQ up to %.3f ppm from the far end's %.3f ppm after the relink",
                worst_ppm,
                startup_far_freq_ppm()
                ));
endtask

// Slave cold start
task automatic test_cold_start_slave();
  longint link_time;
  real snr_db;
  longint errors;
  longint checked;
  string target = "test-top-cold";

  role_master = 1'b0;
  startup_link_up(target, link_time);
  if (link_time >= 0) begin
    startup_steady(symbols, 1'b0, snr_db, errors, checked);
    startup_figure(target, "steady_symbols", $sformatf("%0d", checked), $sformatf(
                   ">= %0d", symbols * 9 / 10), checked >= symbols * 9 / 10);
    startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
    startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                   snr_db >= StartupSnrTarget);
    startup_check(u_monitor.aligned, "receive stream never aligned with the far-end symbols");
    startup_check(checked >= symbols * 9 / 10, $sformatf("only %0d symbols received", checked));
    startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
    startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  end
  startup_report(target);
endtask

// Master cold start: search, echo training, full duplex
task automatic test_cold_start_master();
  longint link_time;
  real snr_db;
  real erle_db;
  int offset;
  longint errors;
  longint checked;
  real code_rate;
  string target = "test-top-cold";

  role_master = 1'b1;
  startup_link_up(target, link_time);
  if (link_time >= 0) begin
    startup_steady(symbols, 1'b1, snr_db, errors, checked);
    startup_erle(erle_db, offset);
    code_rate = real'(startup_code_moves) * 1.0e5 / real'(symbols);
    startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
    startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                   snr_db >= StartupSnrTarget);
    startup_figure(target, "erle_taps_db", $sformatf("%.2f", erle_db), "reported", 1'b1);
    startup_figure(target, "erle_alignment", $sformatf("%0d", offset), "0", offset == 0);
    startup_figure(target, "code_moves_per_1e5", $sformatf("%.0f", code_rate), "reported", 1'b1);
    startup_check(checked >= symbols * 9 / 10, $sformatf("only %0d symbols received", checked));
    startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
    startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  end
  startup_report(target);
endtask

// Link loss after a disturbance and retrain without a reset; loss_none is the same run undisturbed.
// The relink time counts from the last start of the PHY control's schedule before link_ok returns.
task automatic test_loss(input string kind);
  longint link_time;
  longint start;
  longint spent;
  longint detect = -1;
  longint relink = -1;
  longint restart;
  longint disturbance_end;
  int losses_before;
  int losses_after;
  int retrains;
  real far_rms;
  real snr_db;
  longint errors;
  longint checked;
  string role = "slave";
  string target = "test-top-disturb";
  real freq_worst = 0.0;
  real freq_last = 0.0;
  int freq_reads = 0;

  void'($value$plusargs("role=%s", role));
  role_master = (role == "master");
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end
  startup_watch(5000, -1, spent);
  startup_check(link_ok, "link_ok fell before the disturbance");
  startup_read_counter(CNT_LINK_LOSS, losses_before);
  if ($test$plusargs("freq_tolerance")) startup_report_freq(target, "freq_first_link_ppm");
  start = edge_count;
  disturbance_end = start;

  case (kind)
    "burst": begin
      far_rms = startup_far_rms();
      u_line.interference(BurstSymbols, far_rms * $pow(10.0, BurstAboveFarDb / 20.0));
      disturbance_end = start + BurstSymbols;
      $display("burst: %0d symbols, rms %.4f of full scale, far end rms %.4f (+%.0f dB)",
               BurstSymbols, far_rms * $pow(10.0, BurstAboveFarDb / 20.0), far_rms,
               BurstAboveFarDb);
    end
    "open": begin
      u_line.open_cable(OpenCableSymbols);
      disturbance_end = start + OpenCableSymbols;
    end
    "echo_step": u_line.echo_path_step(EchoStepGain, EchoStepShift);
    default: ;
  endcase

  if (kind == "none") begin
    startup_steady(symbols, 1'b0, snr_db, errors, checked);
    startup_read_counter(CNT_LINK_LOSS, losses_after);
    startup_figure(target, "link_losses", $sformatf("%0d", losses_after - losses_before), "0",
                   losses_after == losses_before);
    startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
    startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                   snr_db >= StartupSnrTarget);
    startup_check(losses_after == losses_before, "link loss counted without a disturbance");
    startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
    startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
    startup_report(target);
    return;
  end

  startup_watch(4 * LossDetectTarget, 0, spent);
  if (!link_ok) detect = edge_count - start;
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  startup_figure(target, "loss_detect_symbols", $sformatf("%0d", detect), "<= 2000",
                 detect >= 0 && detect <= LossDetectTarget);
  startup_figure(target, "link_loss_count", $sformatf("%0d", losses_after - losses_before), "1",
                 losses_after == losses_before + 1);
  startup_check(detect >= 0, $sformatf("link_ok still high %0d symbols after the disturbance", spent
                ));
  startup_check(detect <= LossDetectTarget, $sformatf("link loss flagged after %0d symbols", detect
                ));
  startup_check(losses_after == losses_before + 1, $sformatf(
                "CNT_LINK_LOSS moved by %0d", losses_after - losses_before));

  if (detect >= 0) begin
    startup_watch(RelinkTimeout, 1, spent);
    if (link_ok) begin
      restart = u_phy.start_before(startup_rise);
      relink  = startup_rise - restart;
      $display("link_ok back %0d symbols after the disturbance", startup_rise - start);
      $display("link_ok back %0d symbols after the schedule start at %0d, %s the disturbance ended",
               relink, restart, restart >= disturbance_end ? string'("after") : string'("before"));
    end
    startup_read_counter(CNT_RETRAIN, retrains);
    startup_read_counter(CNT_LINK_LOSS, losses_after);
    startup_figure(target, "relink_symbols", $sformatf("%0d", relink), "<= 150000",
                   relink >= 0 && relink <= StartupTarget);
    startup_figure(target, "retrains", $sformatf("%0d", retrains), ">= 1", retrains >= 1);
    startup_check(relink >= 0, $sformatf(
                  "no link_ok within %0d symbols of the disturbance", RelinkTimeout));
    startup_check(relink <= StartupTarget, $sformatf(
                  "link_ok %0d symbols after the schedule restart", relink));
    startup_check(retrains >= 1, "no retrain counted");
    // The counters survive, so the block retrained without a reset
    startup_check(losses_after >= losses_before + 1, "CNT_LINK_LOSS was cleared");
    if (relink >= 0) begin
      startup_watch_freq(5000, freq_worst, freq_last, freq_reads);
      startup_check(link_ok, "link_ok fell again within 5000 symbols of the retrain");
    end
    startup_check_freq(target, freq_worst, freq_last, freq_reads);
  end
  startup_report(target);
endtask

// Master with the partner's holdover error at its limit. The slave's frequency error in holdover
// moves its phase by one code over window 2; in window 3 it tracks again and goes back, so the far
// end reappears in window 4 one code from the phase the master acquired.
localparam real HoldoverCodes = 1.0;
localparam real CodeRateTarget = 0.0;
localparam real ErleTarget = 40.0;

task automatic test_holdover_master();
  longint link_time;
  real snr_db;
  real erle_db;
  int offset;
  longint errors;
  longint checked;
  real code_rate;
  real drift_codes = HoldoverCodes;
  string target = "test-top-holdover";

  void'($value$plusargs("holdover_codes=%f", drift_codes));
  role_master = 1'b1;
  fork
    begin
      wait (int'(u_phy.state) == 2);
      u_line.drift(drift_codes / real'(u_phy.window_length[1]));
      wait (int'(u_phy.state) == 3);
      u_line.drift(0.0);
      $display("holdover: far end moved %.3f codes in window 2 and returns in window 3",
               u_line.round_trip_ticks);
      u_line.step_round_trip(-u_line.round_trip_ticks);
    end
  join_none
  startup_link_up(target, link_time);
  if (link_time >= 0) begin
    startup_steady(symbols, 1'b1, snr_db, errors, checked);
    startup_erle(erle_db, offset);
    code_rate = real'(startup_code_moves) * 1.0e5 / real'(symbols);
    startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
    startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                   snr_db >= StartupSnrTarget);
    startup_figure(target, "erle_db", $sformatf("%.2f", erle_db), ">= 40.0", erle_db >= ErleTarget);
    startup_figure(target, "code_moves_per_1e5", $sformatf("%.0f", code_rate), "0",
                   code_rate <= CodeRateTarget);
    startup_check(checked >= symbols * 9 / 10, $sformatf("only %0d symbols received", checked));
    startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
    startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
    startup_check(erle_db >= ErleTarget, $sformatf("ERLE %.2f dB", erle_db));
    startup_check(code_rate <= CodeRateTarget, $sformatf(
                  "%.0f code moves per 1e5 symbols inside the dead band", code_rate));
  end
  startup_report(target);
endtask

// Slave that loses the link and restarts as master. The role is sampled at the retrain, which
// must then cold-start the timing integrator, the phase, the slip state and the echo taps.
localparam longint RoleOpenSymbols = 3000;
localparam longint RoleRestartGap = 2000;
localparam real RoleTapDropTarget = -10.0;

task automatic startup_tap_energy(output real energy);
  logic [31:0] word;
  energy = 0.0;
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * k), word);
    energy += real'($signed(word)) * real'($signed(word));
  end
endtask

task automatic test_role_change();
  longint link_time;
  longint spent;
  longint restart;
  longint relink = -1;
  logic [31:0] word;
  real freq_before;
  real freq_after;
  real energy_before;
  real energy_after;
  real drop_db;
  real snr_db;
  longint errors;
  longint checked;
  int slips_before[2];
  int slips_after[2];
  int losses;
  bit role_seen;
  seq_state_e gap_state;
  logic [31:0] fails;
  longint code_moves;
  logic [PI_W-1:0] code_last;
  string target = "test-top-role";

  role_master = 1'b0;
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end
  startup_watch(5000, -1, spent);
  apb_read(REG_FREQ, word);
  freq_before = real'($signed(word)) * FreqLsbPpm;
  startup_tap_energy(energy_before);
  startup_read_counter(CNT_SLIP_FWD, slips_before[0]);
  startup_read_counter(CNT_SLIP_BWD, slips_before[1]);
  $display("slave at %.0f ppm: FREQ %.2f ppm, echo tap energy %.3e", u_line.ppm, freq_before,
           energy_before);

  // The far end becomes a loop-timed slave, so its crystal no longer counts
  u_phy.restart_gap = RoleRestartGap;
  role_master = 1'b1;
  u_line.retime(0.0);
  u_line.open_cable(RoleOpenSymbols);
  startup_watch(4 * LossDetectTarget, 0, spent);
  startup_check(!link_ok, "no link loss after the cable opened");
  startup_read_counter(CNT_LINK_LOSS, losses);
  startup_check(losses >= 1, "no link loss counted");

  // Taps after the cold start, with the local transmitter off in the restart gap
  wait (int'(u_phy.state) == 5);
  wait_cycles(RoleRestartGap / 2);
  startup_tap_energy(energy_after);
  drop_db = (energy_after > 0.0) ? 10.0 * $log10(energy_after / energy_before) : -300.0;
  apb_read(REG_STATUS, word);
  role_seen = word[STATUS_ROLE_MASTER];
  gap_state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);

  // Window 1 as master: timing held with a cleared integrator, so the code stands still
  wait (int'(u_phy.state) == 1);
  restart = u_phy.window1_start;
  wait_cycles(16);
  code_last  = pi_code;
  code_moves = 0;
  apb_read(REG_FREQ, word);
  freq_after = real'($signed(word)) * FreqLsbPpm;
  while (int'(u_phy.state) == 1) begin
    @(posedge clk);
    if (pi_code != code_last) code_moves++;
    code_last = pi_code;
  end
  startup_read_counter(CNT_SLIP_FWD, slips_after[0]);
  startup_read_counter(CNT_SLIP_BWD, slips_after[1]);

  startup_watch(StartupTimeout, 1, spent);
  if (link_ok) relink = startup_rise - u_phy.start_before(startup_rise);
  apb_read(REG_TRAIN_FAIL, fails);

  startup_figure(target, "role_master", $sformatf("%0b", role_seen), "1", role_seen);
  startup_figure(target, "train_fail", $sformatf("0x%02h", fails[FAIL_W-1:0]), "0x00",
                 fails[FAIL_W-1:0] == '0);
  startup_figure(target, "state_restart_gap", gap_state.name(), "SEQ_WAIT", gap_state == SEQ_WAIT);
  startup_figure(target, "freq_window1_ppm", $sformatf("%.3f", freq_after), "0", freq_after == 0.0);
  startup_figure(target, "code_moves_window1", $sformatf("%0d", code_moves), "0", code_moves == 0);
  startup_figure(target, "slips_window1", $sformatf(
                 "%0d", slips_after[0] + slips_after[1] - slips_before[0] - slips_before[1]), "0",
                 slips_after[0] + slips_after[1] == slips_before[0] + slips_before[1]);
  startup_figure(target, "echo_tap_energy_db", $sformatf("%.1f", drop_db), "<= -10",
                 drop_db <= RoleTapDropTarget);
  startup_figure(target, "relink_symbols", $sformatf("%0d", relink), "<= 150000",
                 relink >= 0 && relink <= StartupTarget);
  startup_check(role_seen, "STATUS.ROLE_MASTER is 0 after the retrain");
  startup_check(gap_state == SEQ_WAIT, $sformatf(
                "%s in the restart gap, where the master waits for window 1", gap_state.name()));
  startup_check(fails[FAIL_W-1:0] == '0, $sformatf(
                "TRAIN_FAIL 0x%02h after the retrain as master", fails[FAIL_W-1:0]));
  startup_check(freq_after == 0.0, $sformatf("FREQ %.3f ppm in window 1 as master", freq_after));
  startup_check(code_moves == 0, $sformatf("pi_code moved %0d times in window 1", code_moves));
  startup_check(slips_after[0] + slips_after[1] == slips_before[0] + slips_before[1],
                "slip counted in window 1");
  startup_check(drop_db <= RoleTapDropTarget, $sformatf(
                "echo taps kept %.1f dB of their energy over the retrain", drop_db));
  startup_check(relink >= 0 && relink <= StartupTarget, $sformatf(
                "link_ok %0d symbols after the schedule restart as master", relink));

  if (relink >= 0) begin
    startup_full_duplex();
    startup_steady(symbols, 1'b0, snr_db, errors, checked);
    startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
    startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                   snr_db >= StartupSnrTarget);
    startup_check(errors == 0, $sformatf("%0d symbol errors as master", errors));
    startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB as master", snr_db));
  end
  startup_report(target);
endtask

// Far end silent through and beyond echo training: no link, no loop saturating
localparam longint SilentCycles = 150000;

task automatic test_far_silent();
  longint spent;
  int count;
  int saturations = 0;
  logic [31:0] word;
  string target = "test-top-far";

  role_master = 1'b1;
  u_line.load_profile(profile_path);
  u_phy.set_windows(30000, 40000, 30000, 30000);
  u_phy.far_override = 1;
  apply_reset();
  startup_program_tail();
  u_phy.start_training();
  startup_watch(SilentCycles, -1, spent);
  for (int index = int'(CNT_SAT_EC); index <= int'(CNT_SAT_TR); index++) begin
    startup_read_counter(cnt_e'(index), count);
    saturations += count;
  end
  apb_read(REG_FREQ, word);
  startup_figure(target, "link_ok_rises", $sformatf("%0d", startup_rises), "0", startup_rises == 0);
  startup_figure(target, "saturation_counts", $sformatf("%0d", saturations), "0", saturations == 0);
  startup_figure(target, "freq_lsb", $sformatf("%0d", $signed(word)), "reported", 1'b1);
  startup_check(startup_rises == 0, "link_ok rose with the far end silent");
  startup_check(saturations == 0, $sformatf(
                "%0d saturation events with the far end silent", saturations));
  startup_report(target);
endtask

// Far end present during the master's echo training in window 1: TRAIN_FAIL and a retrain, then
// a normal schedule brings the link up. The far end starts after the echo average has settled and
// before the echo gears end, because only then does the block see it as a far end.
localparam longint FarInEchoStart = 5000;

task automatic test_far_in_echo();
  longint spent;
  longint relink = -1;
  logic [31:0] fails;
  int retrains;
  string target = "test-top-far";

  role_master = 1'b1;
  u_line.load_profile(profile_path);
  u_phy.set_windows(30000, 40000, 30000, 30000);
  apply_reset();
  startup_program_tail();
  u_phy.start_training();
  wait_cycles(FarInEchoStart);
  u_phy.far_override = 2;
  wait (int'(u_phy.state) == 2);
  apb_read(REG_TRAIN_FAIL, fails);
  startup_read_counter(CNT_RETRAIN, retrains);
  u_phy.far_override = 0;
  startup_figure(target, "train_fail_far_end", $sformatf("%0b", fails[FAIL_FAR_END_IN_ECHO]), "1",
                 fails[FAIL_FAR_END_IN_ECHO]);
  startup_figure(target, "retrains_window1", $sformatf("%0d", retrains), ">= 1", retrains >= 1);
  startup_check(fails[FAIL_FAR_END_IN_ECHO], $sformatf(
                "TRAIN_FAIL 0x%02h after window 1 with the far end on", fails[FAIL_W-1:0]));
  startup_check(retrains >= 1, "no retrain after the far end was seen in echo training");
  startup_check(startup_rises == 0, "link_ok rose with the far end in echo training");

  startup_watch(RelinkTimeout, 1, spent);
  if (link_ok) relink = startup_rise - u_phy.start_before(startup_rise);
  startup_figure(target, "relink_symbols", $sformatf("%0d", relink), "<= 150000",
                 relink >= 0 && relink <= StartupTarget);
  startup_check(relink >= 0 && relink <= StartupTarget, $sformatf(
                "link_ok %0d symbols after the schedule restart", relink));
  startup_report(target);
endtask

// Master that takes a later window as window 1 and finishes its echo there, so the far end first
// meets it in window 4 with the echo done. The far end must end that training as FAR_END_IN_ECHO,
// the retrain waits for the restart gap, and the next schedule brings the link up.
localparam longint FarQuietSymbols = 3000;
localparam longint FarRetrainDelay = 1500;
localparam longint FarExitTarget = 2000;
localparam longint FarGapLimit = 40000;

task automatic far_start();
  role_master = 1'b1;
  u_line.load_profile(profile_path);
  u_phy.set_windows(30000, 40000, 30000, 30000);
  apply_reset();
  startup_program_tail();
  u_phy.start_training();
endtask

task automatic far_window4_exit(input string target);
  longint spent;
  longint relink = -1;
  longint waited = 0;
  logic [31:0] word;
  logic [31:0] fails;
  seq_state_e exit_state;
  seq_state_e gap_state = SEQ_IDLE;
  bit gap_seen = 1'b0;

  // Fail bits from here on belong to window 4
  apb_write(REG_TRAIN_FAIL, 32'((1 << FAIL_W) - 1));
  startup_watch(FarExitTarget, -1, spent);
  apb_read(REG_STATUS, word);
  exit_state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);
  apb_read(REG_TRAIN_FAIL, fails);

  // State in the middle of the restart gap, which lasts only RESTART_GAP cycles
  while (int'(u_phy.state) != 5 && waited < FarGapLimit) begin
    @(posedge clk);
    waited++;
  end
  if (int'(u_phy.state) == 5) begin
    gap_seen = 1'b1;
    wait_cycles(u_phy.restart_gap / 2);
    apb_read(REG_STATUS, word);
    gap_state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);
  end
  startup_check(startup_rises == 0, "link_ok rose before the schedule restarted");

  startup_watch(RelinkTimeout, 1, spent);
  if (link_ok) relink = startup_rise - u_phy.start_before(startup_rise);

  startup_figure(target, "state_after_far_end", exit_state.name(), "SEQ_WAIT",
                 exit_state == SEQ_WAIT);
  startup_figure(target, "train_fail_far_end", $sformatf("%0b", fails[FAIL_FAR_END_IN_ECHO]), "1",
                 fails[FAIL_FAR_END_IN_ECHO]);
  startup_figure(target, "state_restart_gap", gap_seen ? gap_state.name() : "no gap", "SEQ_WAIT",
                 gap_seen && gap_state == SEQ_WAIT);
  startup_figure(target, "relink_symbols", $sformatf("%0d", relink), "<= 150000",
                 relink >= 0 && relink <= StartupTarget);
  startup_check(
      exit_state == SEQ_WAIT, $sformatf(
      "%s %0d symbols after the far end returned in window 4", exit_state.name(), FarExitTarget));
  startup_check(fails[FAIL_FAR_END_IN_ECHO], $sformatf(
                "TRAIN_FAIL 0x%02h in window 4, FAR_END_IN_ECHO expected", fails[FAIL_W-1:0]));
  startup_check(gap_seen, "the PHY control never reached its restart gap");
  startup_check(!gap_seen || gap_state == SEQ_WAIT, $sformatf(
                "%s in the restart gap, where the retrain waits for window 1", gap_state.name()));
  startup_check(relink >= 0 && relink <= StartupTarget, $sformatf(
                "link_ok %0d symbols after the schedule restart", relink));
endtask

// Software retrain in a quiet stretch at the end of window 2, so window 3 is taken as window 1
task automatic test_far_retrain_gap();
  longint spent;
  longint window2_end;
  string  target = "test-top-far";

  far_start();
  window2_end = u_phy.window1_start + u_phy.window_length[0] + u_phy.window_length[1];
  startup_watch(window2_end - FarQuietSymbols - u_phy.cycle, -1, spent);
  u_phy.far_override = 1;
  startup_watch(FarRetrainDelay, -1, spent);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  $display("far end silent from %0d, retrain requested at %0d, window 3 at %0d",
           window2_end - FarQuietSymbols, u_phy.cycle, window2_end);
  startup_watch(StartupTimeout, FullDuplexWindow, spent);
  u_phy.far_override = 0;
  far_window4_exit(target);
  startup_report(target);
endtask

// Far end silent in window 2, so the master's window-1 training lasts until window 4
task automatic test_far_silent_window2();
  longint spent;
  string  target = "test-top-far";

  u_phy.far_override = 1;
  far_start();
  startup_watch(StartupTimeout, FullDuplexWindow, spent);
  u_phy.far_override = 0;
  far_window4_exit(target);
  startup_report(target);
endtask

task automatic test_startup(input string name);
  case (name)
    "cold_start_slave": test_cold_start_slave();
    "cold_start_master": test_cold_start_master();
    "holdover_master": test_holdover_master();
    "role_change": test_role_change();
    "far_silent": test_far_silent();
    "far_in_echo": test_far_in_echo();
    "far_retrain_gap": test_far_retrain_gap();
    "far_silent_window2": test_far_silent_window2();
    default: test_loss(name.substr(5, name.len() - 1));
  endcase
endtask

`include "dfy_test_disturb.sv"

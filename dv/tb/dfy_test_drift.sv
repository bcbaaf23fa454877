// Master tracking a round trip that drifts or wanders, and slips while every loop adapts
localparam int DriftBlock = 5000;
localparam real TicksPerPpm = 1.28e-4;

// Phase error bound of full-duplex tracking, on the flattest profile's slope: the dead band, the lag
// of the 2^kp filter at the tracking gear, the dwell, which costs at most one code, and twice the
// filtered detector noise of len07_con4, the profile these tests run on
localparam real DriftSlopeMin = 0.75;
localparam real DriftNoiseSigma = 0.097;
localparam real DriftFilterSymbols = 4096.0;
localparam real DriftBandDwell = 4096.0;
localparam real DriftTwoPi = 6.28318530717959;

function automatic real drift_phase_bound(input real rate);
  real dwell = rate * DriftBandDwell;
  if (dwell > 1.0 / DriftSlopeMin) dwell = 1.0 / DriftSlopeMin;
  return (real'(TR_DEAD_BAND_DEF) + 0.5 + 2.0 * DriftNoiseSigma) / DriftSlopeMin +
      rate * DriftFilterSymbols + dwell;
endfunction
localparam int SlipSettle = 2000;
localparam int SlipErleWindow = 8000;
localparam int SlipErleRecord = 60000;
localparam int SlipErrorsPerBackward = 8;

// Master slips seen at pi_code, with the cycle of each
longint drift_slips[2] = '{0, 0};
logic [PI_W-1:0] drift_code_before = '0;

always @(posedge clk) begin
  if (rst_n && role_master) begin
    if (drift_code_before == PI_W'(PI_STEPS - 1) && pi_code == '0) begin
      drift_slips[0]++;
      $display("slip: forward at cycle %0d", edge_count);
    end
    if (drift_code_before == '0 && pi_code == PI_W'(PI_STEPS - 1)) begin
      drift_slips[1]++;
      $display("slip: backward at cycle %0d", edge_count);
    end
  end
  drift_code_before = pi_code;
end

// Sampling phase against the far-end grid, block by block, relative to the phase before the drift
bit  drift_monitor_on = 1'b0;
real drift_phase_ref = 0.0;
real drift_phase_worst = 0.0;
int  drift_blocks = 0;

function automatic real drift_circular(input real ticks);
  real value = ticks;
  while (value > 64.0) value -= 128.0;
  while (value < -64.0) value += 128.0;
  return value;
endfunction

task automatic drift_monitor();
  real error;
  while (drift_monitor_on) begin
    u_line.clear_phase();
    wait_cycles(DriftBlock);
    error = drift_circular(u_line.phase_mean() - drift_phase_ref);
    if (error < 0.0) error = -error;
    if (error > drift_phase_worst) drift_phase_worst = error;
    drift_blocks++;
  end
endtask

// Slow drift (+drift_ppm=) or sinusoidal wander (+wander_codes=, +wander_period=) in window 4
task automatic test_master_drift();
  longint link_time;
  real drift_ppm = 0.0;
  real wander_codes = 0.0;
  real wander_period = 100000.0;
  real rate;
  real bound;
  real snr_db;
  real erle_db;
  int offset;
  longint errors;
  longint checked;
  int losses;
  logic [PI_W-1:0] code_start;
  string target = "test-top-drift";

  void'($value$plusargs("drift_ppm=%f", drift_ppm));
  void'($value$plusargs("wander_codes=%f", wander_codes));
  void'($value$plusargs("wander_period=%f", wander_period));
  role_master = 1'b1;
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end

  u_line.clear_phase();
  wait_cycles(DriftBlock);
  drift_phase_ref = u_line.phase_mean();
  code_start = pi_code;
  $display("drift: %.3f ppm, wander %.2f codes over %.0f symbols, %0d symbols, phase %.2f code %0d",
           drift_ppm, wander_codes, wander_period, symbols, drift_phase_ref, code_start);

  rate = drift_ppm * TicksPerPpm;
  if (rate < 0.0) rate = -rate;
  if (DriftTwoPi * wander_codes / wander_period > rate)
    rate = DriftTwoPi * wander_codes / wander_period;
  bound = drift_phase_bound(rate);
  $display("drift: phase bound %.2f codes at %.2e codes per symbol", bound, rate);

  u_line.drift(drift_ppm * TicksPerPpm);
  if (wander_codes != 0.0) u_line.wander(wander_codes, wander_period);
  drift_monitor_on = 1'b1;
  fork
    drift_monitor();
  join_none
  startup_steady(symbols, 1'b1, snr_db, errors, checked);
  drift_monitor_on = 1'b0;
  startup_erle(erle_db, offset);
  startup_read_counter(CNT_LINK_LOSS, losses);

  startup_figure(target, "round_trip_moved_codes", $sformatf("%.2f", u_line.round_trip()),
                 "reported", 1'b1);
  startup_figure(target, "code_moved", $sformatf("%0d", int'(PI_W'(pi_code - code_start))),
                 "reported", 1'b1);
  startup_figure(target, "code_moves", $sformatf("%0d", startup_code_moves), "reported", 1'b1);
  startup_figure(target, "phase_error_codes", $sformatf("%.2f", drift_phase_worst), $sformatf(
                 "<= %.2f", bound), drift_phase_worst <= bound);
  startup_figure(target, "link_losses", $sformatf("%0d", losses), "0", losses == 0);
  startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
  startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                 snr_db >= StartupSnrTarget);
  startup_figure(target, "erle_db", $sformatf("%.2f", erle_db), ">= 40.0", erle_db >= ErleTarget);
  startup_check(drift_blocks > 0, "no phase block measured");
  startup_check(drift_phase_worst <= bound, $sformatf(
                "sampling phase %.2f codes off the far-end grid", drift_phase_worst));
  startup_check(losses == 0, $sformatf("%0d link losses while drifting", losses));
  startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
  startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  startup_check(erle_db >= ErleTarget, $sformatf("ERLE %.2f dB", erle_db));
  startup_report(target);
endtask

// Master slips while adapting. The round trip drifts at +slip_rate= codes per symbol until the
// next slip of the plan (+slips=, one letter per slip: d backward, u forward), then stands still
// while the ERLE is measured.
task automatic test_master_slips();
  longint link_time;
  real rate = 1.0e-3;
  string plan = "du";
  real erle_db;
  int offset;
  real snr_db;
  real worst_erle = 1.0e9;
  int erle_count = 0;
  int counts[2];
  int base[2];
  int expected[2] = '{0, 0};
  int losses;
  longint spent;
  longint leg_start;
  longint errors;
  longint checked;
  int backward;
  int settle = SlipSettle;
  bit up;
  string target = "test-top-drift";

  void'($value$plusargs("slip_rate=%f", rate));
  void'($value$plusargs("slips=%s", plan));
  void'($value$plusargs("slip_settle=%d", settle));
  role_master = 1'b1;
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end
  $display("slips: plan %s at %.2e codes per symbol from code %0d, settling %0d symbols", plan,
           rate, pi_code, settle);

  u_recorder.start(out_folder, int'(SLICER_LEVEL_DEF));
  u_monitor.start();
  startup_echo.delete();
  startup_tx.delete();
  startup_erle_on = 1'b1;
  startup_read_counter(CNT_SLIP_FWD, base[0]);
  startup_read_counter(CNT_SLIP_BWD, base[1]);
  drift_slips = '{0, 0};
  for (int i = 0; i < plan.len(); i++) begin
    up = (plan[i] == "u");
    if (up) expected[0]++;
    else expected[1]++;
    u_line.drift(up ? rate : -rate);
    leg_start = edge_count;
    while ((drift_slips[0] < expected[0] || drift_slips[1] < expected[1]) &&
           edge_count - leg_start < longint'(200.0 / rate))
    @(posedge clk);
    u_line.drift(0.0);
    startup_watch(settle, -1, spent);
    if (drift_slips[0] != expected[0] || drift_slips[1] != expected[1]) begin
      startup_check(1'b0, $sformatf(
                    "slip %0d of %s: %0d forward and %0d backward slips at pi_code",
                    i + 1,
                    plan,
                    drift_slips[0],
                    drift_slips[1]
                    ));
      break;
    end

    startup_watch(SlipErleWindow, -1, spent);
    startup_erle(erle_db, offset, SlipErleWindow);
    erle_count++;
    startup_erle_on = 1'b1;
    if (startup_echo.size() > SlipErleRecord) begin
      startup_echo = startup_echo[startup_echo.size()-SlipErleRecord:$];
      startup_tx   = startup_tx[startup_tx.size()-SlipErleRecord:$];
    end
    if (erle_db < worst_erle) worst_erle = erle_db;
    startup_figure(target, $sformatf("erle_after_slip_%0d_db", i + 1), $sformatf("%.2f", erle_db),
                   ">= 40.0", erle_db >= ErleTarget);
    startup_check(erle_db >= ErleTarget, $sformatf("ERLE %.2f dB after slip %0d", erle_db, i + 1));
  end
  startup_erle_on = 1'b0;
  u_recorder.stop();
  u_monitor.stop();
  snr_db  = u_recorder.snr_db();
  errors  = u_monitor.errors;
  checked = u_monitor.checked;
  startup_read_counter(CNT_LINK_LOSS, losses);
  startup_read_counter(CNT_SLIP_FWD, counts[0]);
  startup_read_counter(CNT_SLIP_BWD, counts[1]);
  counts[0] -= base[0];
  counts[1] -= base[1];
  backward = expected[1];

  startup_figure(target, "slips_forward", $sformatf("%0d", drift_slips[0]), $sformatf(
                 "%0d", expected[0]), drift_slips[0] == expected[0]);
  startup_figure(target, "slips_backward", $sformatf("%0d", drift_slips[1]), $sformatf(
                 "%0d", expected[1]), drift_slips[1] == expected[1]);
  startup_figure(target, "worst_erle_db", erle_count > 0 ? $sformatf("%.2f", worst_erle) : "none",
                 ">= 40.0", erle_count > 0 && worst_erle >= ErleTarget);
  startup_figure(target, "link_losses", $sformatf("%0d", losses), "0", losses == 0);
  startup_figure(target, "symbol_errors", $sformatf("%0d", errors), $sformatf(
                 "<= %0d", SlipErrorsPerBackward * backward),
                 errors <= SlipErrorsPerBackward * backward);
  startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                 snr_db >= StartupSnrTarget);
  startup_check(erle_count == plan.len(), $sformatf(
                "ERLE measured after %0d of %0d slips", erle_count, plan.len()));
  startup_check(counts[0] == int'(drift_slips[0]) && counts[1] == int'(drift_slips[1]), $sformatf(
                "CNT_SLIP_FWD %0d and CNT_SLIP_BWD %0d, %0d and %0d slips at pi_code",
                counts[0],
                counts[1],
                drift_slips[0],
                drift_slips[1]
                ));
  startup_check(losses == 0, $sformatf("%0d link losses", losses));
  startup_check(errors <= SlipErrorsPerBackward * backward, $sformatf("%0d symbol errors", errors));
  startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  startup_report(target);
endtask

// FREQ reads while the master tracks in full duplex
longint drift_freq_reads = 0;
longint drift_freq_moves = 0;
real drift_freq_worst = 0.0;

task automatic drift_watch_freq(input longint cycles, input logic [31:0] reference);
  longint spent;
  longint left = cycles;
  logic [31:0] word;
  real change;
  while (left > 0) begin
    startup_watch(left < FreqPollGap ? left : FreqPollGap, -1, spent);
    left -= (left < FreqPollGap) ? left : FreqPollGap;
    apb_read(REG_FREQ, word);
    drift_freq_reads++;
    if (word != reference) drift_freq_moves++;
    change = real'($signed(word) - $signed(reference)) * FreqLsbPpm;
    if (change < 0.0) change = -change;
    if (change > drift_freq_worst) drift_freq_worst = change;
  end
endtask

// Sampling phase of the next block in which pi_code stands still
task automatic drift_still_phase(input logic [31:0] reference, output real phase);
  logic [PI_W-1:0] code;
  for (int attempt = 0; attempt < 20; attempt++) begin
    code = pi_code;
    startup_code_moves = 0;
    u_line.clear_phase();
    drift_watch_freq(FreqPollGap, reference);
    phase = u_line.phase_mean();
    if (pi_code == code && startup_code_moves == 0) return;
  end
  fail("pi_code never stood still for a phase measurement");
endtask

// Master whose round trip stands still with its lock point hold_offset codes from pi_code, inside
// the dead band, then the wander of drift-wander. The lock point is the model's Mueller-Muller zero,
// and the phase bound is checked against it.
task automatic test_master_hold();
  longint link_time;
  longint hold_symbols = 300000;
  real hold_offset = 0.3;
  real wander_codes = 4.0;
  real wander_period = 100000.0;
  real phase;
  real placed;
  real shift;
  real bound;
  real snr_db;
  real erle_db;
  int offset;
  int losses;
  int saturations[2];
  longint falls_before;
  longint hold_moves;
  logic [31:0] reference;
  string target = "test-top-drift";

  void'($value$plusargs("hold_symbols=%d", hold_symbols));
  void'($value$plusargs("hold_offset=%f", hold_offset));
  void'($value$plusargs("wander_codes=%f", wander_codes));
  void'($value$plusargs("wander_period=%f", wander_period));
  if (scenario_path.len() == 0) fail("master_hold needs +scenario= for the model's lock point");
  read_scenario(scenario_path);
  role_master = 1'b1;
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end

  // Lock point placed hold_offset codes above the code
  apb_read(REG_FREQ, reference);
  startup_read_counter(CNT_SAT_TR, saturations[0]);
  falls_before = startup_falls;
  startup_count_codes = 1'b1;
  drift_still_phase(reference, phase);
  shift = drift_circular(phase - scenario_lock_phase + hold_offset);
  u_line.step_round_trip(shift);
  drift_still_phase(reference, phase);
  placed = drift_circular(scenario_lock_phase - phase);
  $display("hold: code %0d, round trip stepped %.2f codes, lock point %.2f codes above the code",
           pi_code, shift, placed);

  // Still round trip
  startup_code_moves = 0;
  drift_watch_freq(hold_symbols, reference);
  hold_moves = startup_code_moves;
  $display("hold: %0d symbols, %0d code moves, FREQ moved in %0d of %0d reads", hold_symbols,
           hold_moves, drift_freq_moves, drift_freq_reads);

  // Wander, judged against the lock point
  drift_phase_ref = scenario_lock_phase;
  bound = drift_phase_bound(DriftTwoPi * wander_codes / wander_period);
  u_line.wander(wander_codes, wander_period);
  u_recorder.start(out_folder, int'(SLICER_LEVEL_DEF));
  u_monitor.start();
  startup_echo.delete();
  startup_tx.delete();
  startup_erle_on  = 1'b1;
  drift_monitor_on = 1'b1;
  fork
    drift_monitor();
  join_none
  drift_watch_freq(symbols, reference);
  drift_monitor_on = 1'b0;
  startup_count_codes = 1'b0;
  u_recorder.stop();
  u_monitor.stop();
  snr_db = u_recorder.snr_db();
  startup_erle(erle_db, offset);
  startup_read_counter(CNT_LINK_LOSS, losses);
  startup_read_counter(CNT_SAT_TR, saturations[1]);

  startup_figure(target, "lock_point_offset_codes", $sformatf("%.2f", placed), $sformatf(
                 "%.2f", hold_offset), 1'b1);
  startup_figure(target, "hold_symbols", $sformatf("%0d", hold_symbols), "reported", 1'b1);
  startup_figure(target, "hold_code_moves", $sformatf("%0d", hold_moves), "reported", 1'b1);
  startup_figure(target, "wander_code_moves", $sformatf("%0d", startup_code_moves), "reported",
                 1'b1);
  startup_figure(target, "freq_ppm", $sformatf("%.3f", real'($signed(reference)) * FreqLsbPpm),
                 "reported", 1'b1);
  startup_figure(target, "freq_moves", $sformatf("%0d of %0d", drift_freq_moves, drift_freq_reads),
                 "0", drift_freq_moves == 0);
  startup_figure(target, "freq_change_ppm", $sformatf("%.3f", drift_freq_worst), "0",
                 drift_freq_moves == 0);
  startup_figure(target, "cnt_sat_tr", $sformatf("%0d", saturations[1] - saturations[0]), "0",
                 saturations[1] == saturations[0]);
  startup_figure(target, "phase_error_codes", $sformatf("%.2f", drift_phase_worst), $sformatf(
                 "<= %.2f", bound), drift_phase_worst <= bound);
  startup_figure(target, "link_losses", $sformatf("%0d", losses), "0", losses == 0);
  startup_figure(target, "symbol_errors", $sformatf("%0d", u_monitor.errors), "0",
                 u_monitor.errors == 0);
  startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                 snr_db >= StartupSnrTarget);
  startup_figure(target, "erle_db", $sformatf("%.2f", erle_db), ">= 40.0", erle_db >= ErleTarget);
  startup_check(drift_freq_reads > 0 && drift_blocks > 0, "FREQ or the phase never measured");
  startup_check(drift_freq_moves == 0, $sformatf(
                "FREQ moved by up to %.3f ppm in TRACK_FD (%0d of %0d reads)",
                drift_freq_worst,
                drift_freq_moves,
                drift_freq_reads
                ));
  startup_check(saturations[1] == saturations[0], $sformatf(
                "CNT_SAT_TR counted %0d in full duplex", saturations[1] - saturations[0]));
  startup_check(drift_phase_worst <= bound, $sformatf(
                "sampling phase %.2f codes off the lock point", drift_phase_worst));
  startup_check(startup_falls == falls_before, "link_ok fell in full duplex");
  startup_check(losses == 0, $sformatf("%0d link losses", losses));
  startup_check(u_monitor.errors == 0, $sformatf("%0d symbol errors", u_monitor.errors));
  startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  startup_check(erle_db >= ErleTarget, $sformatf("ERLE %.2f dB", erle_db));
  startup_report(target);
endtask

// Code changes in window 4, counted from its start
longint drift_window4_moves = 0;
logic [PI_W-1:0] drift_window4_code = '0;
int drift_phy_before = 0;

always @(posedge clk) begin
  if (int'(u_phy.state) == FullDuplexWindow) begin
    if (drift_phy_before != FullDuplexWindow) drift_window4_moves = 0;
    else if (pi_code != drift_window4_code) drift_window4_moves++;
  end
  drift_window4_code = pi_code;
  drift_phy_before   = int'(u_phy.state);
end

// Master whose lock point lies lock_code codes up from code 0 at the end of window 2, beyond the
// wrap. The search cannot put the code below such a lock point on this profile, because the pulse
// peak lies above the lock point, so the far end starts with its peak on search_code and the round
// trip moves the lock point up across the wrap early in acquisition, in the fast gears.
task automatic test_master_lock();
  longint link_time;
  real lock_code = 137.0;
  real search_code = 124.0;
  longint lock_delay = 1000;
  longint lock_ramp = 6000;
  real trip;
  int step_code = -1;
  real peak_phase;
  real start_lock;
  real shift;
  real snr_db;
  real erle_db;
  int offset;
  longint errors;
  longint checked;
  int losses;
  int acquire_code = -1;
  int window2_code = -1;
  int window3_code = -1;
  longint window3_slips = 0;
  longint slips_before;
  string target = "test-top-drift";

  void'($value$plusargs("lock_code=%f", lock_code));
  void'($value$plusargs("search_code=%f", search_code));
  void'($value$plusargs("lock_delay=%d", lock_delay));
  void'($value$plusargs("lock_ramp=%d", lock_ramp));
  if (scenario_path.len() == 0) fail("master_lock needs +scenario= for the model's lock point");
  read_scenario(scenario_path);
  peak_phase = real'(scenario_pi_code) - scenario_fe_offset_ui * real'(PI_STEPS);
  startup_fe_offset = (search_code - peak_phase) / real'(PI_STEPS);
  startup_fe_offset -= $floor(startup_fe_offset);
  start_lock = scenario_lock_phase + startup_fe_offset * real'(PI_STEPS);
  shift = drift_circular(lock_code - start_lock);
  $display("lock: peak on code %.1f, lock point %.2f until acquisition, then %.2f (step %.2f)",
           search_code, start_lock, lock_code, shift);
  role_master = 1'b1;
  fork
    begin
      wait (startup_last_state == int'(SEQ_ACQ_BLIND));
      acquire_code = int'(pi_code);
      wait_cycles(lock_delay);
      step_code = int'(pi_code);
      trip = u_line.round_trip_ticks + shift;
      u_line.drift(shift / real'(lock_ramp));
      wait_cycles(lock_ramp);
      u_line.drift(0.0);
      u_line.step_round_trip(trip - u_line.round_trip_ticks);
      wait (int'(u_phy.state) == 3);
      window2_code = int'(pi_code);
      slips_before = drift_slips[0] + drift_slips[1];
      wait (int'(u_phy.state) == FullDuplexWindow);
      window3_code  = int'(pi_code);
      window3_slips = drift_slips[0] + drift_slips[1] - slips_before;
    end
  join_none
  startup_link_up(target, link_time);
  if (link_time < 0) begin
    startup_report(target);
    return;
  end
  startup_steady(symbols, 1'b1, snr_db, errors, checked);
  startup_erle(erle_db, offset);
  startup_read_counter(CNT_LINK_LOSS, losses);

  startup_figure(target, "code_at_acquisition", $sformatf("%0d", acquire_code), "reported", 1'b1);
  startup_figure(target, "code_before_move", $sformatf("%0d", step_code), "reported", 1'b1);
  startup_figure(target, "code_end_window2", $sformatf("%0d", window2_code), "reported", 1'b1);
  startup_figure(target, "code_end_window3", $sformatf("%0d", window3_code), "reported", 1'b1);
  startup_figure(target, "slips_window3", $sformatf("%0d", window3_slips), "reported", 1'b1);
  startup_figure(target, "code_moves_window4", $sformatf("%0d", drift_window4_moves), "0",
                 drift_window4_moves == 0);
  startup_figure(target, "link_losses", $sformatf("%0d", losses), "0", losses == 0);
  startup_figure(target, "symbol_errors", $sformatf("%0d", errors), "0", errors == 0);
  startup_figure(target, "snr_db", $sformatf("%.2f", snr_db), ">= 21.0",
                 snr_db >= StartupSnrTarget);
  startup_figure(target, "erle_db", $sformatf("%.2f", erle_db), ">= 40.0", erle_db >= ErleTarget);
  startup_check(acquire_code >= 0, "acquisition never seen in STATUS");
  startup_check(
      drift_window4_moves == 0, $sformatf(
      "%0d code changes in window 4, away from the echo trained in window 3", drift_window4_moves));
  startup_check(losses == 0, $sformatf("%0d link losses", losses));
  startup_check(errors == 0, $sformatf("%0d symbol errors", errors));
  startup_check(snr_db >= StartupSnrTarget, $sformatf("slicer SNR %.2f dB", snr_db));
  startup_check(erle_db >= ErleTarget, $sformatf("ERLE %.2f dB", erle_db));
  startup_report(target);
endtask

task automatic test_drift(input string name);
  case (name)
    "master_drift": test_master_drift();
    "master_hold": test_master_hold();
    "master_lock": test_master_lock();
    default: test_master_slips();
  endcase
endtask

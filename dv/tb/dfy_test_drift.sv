// Master tracking a round trip that drifts or wanders, and slips while every loop adapts
localparam int DriftBlock = 5000;
localparam real TicksPerPpm = 1.28e-4;

// Dead band rule of the timing recovery document: the code moves once the filtered detector
// error passes DEAD_BAND + 1/2 X LSB, on the flattest profile's slope, and the filter of
// 2^kp symbols at the tracking gear lags a moving round trip by its rate times 2^kp
localparam real DriftSlopeMin = 0.75;
localparam real DriftFilterSymbols = 4096.0;
localparam real DriftTwoPi = 6.28318530717959;

function automatic real drift_phase_bound(input real rate);
  return (real'(TR_DEAD_BAND_DEF) + 0.5) / DriftSlopeMin + rate * DriftFilterSymbols;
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

task automatic test_drift(input string name);
  case (name)
    "master_drift": test_master_drift();
    default: test_master_slips();
  endcase
endtask

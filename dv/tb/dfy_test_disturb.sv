// Disturbance sweep: 20 dB bursts in every training window and in tracking, open cables
localparam longint SweepWindowOffset = 1000;
localparam longint SweepTrackDelay = 5000;
localparam longint SweepHold = 5000;
localparam longint SweepWindowTimeout = 250000;

// First schedule start at or after a cycle, -1 when there is none yet
function automatic longint sweep_start_after(input longint limit);
  for (int i = 0; i < u_phy.schedule_starts.size(); i++)
  if (u_phy.schedule_starts[i] >= limit) return u_phy.schedule_starts[i];
  return -1;
endfunction

function automatic int sweep_starts_after(input longint limit);
  int count = 0;
  for (int i = 0; i < u_phy.schedule_starts.size(); i++)
  if (u_phy.schedule_starts[i] >= limit) count++;
  return count;
endfunction

// One case: +shape=burst or open, +at=w1 to w4 or track, +length= in symbols, +role=
task automatic test_disturb_sweep();
  string role = "slave";
  string shape = "burst";
  string at = "track";
  string target = "test-top-disturb-sweep";
  longint length = 2000;
  int window = 0;
  longint link_time;
  longint spent;
  longint waited;
  longint start;
  longint finish;
  longint detect = -1;
  longint rise = -1;
  longint reference = -1;
  longint relink = -1;
  longint after_end = -1;
  longint rises_before;
  longint falls_before;
  longint false_rises;
  int losses_before;
  int losses_after;
  int retrains;
  int restarts;
  real far_rms;
  real burst_rms = 0.0;
  real freq_ppm;
  real freq_worst = 0.0;
  real freq_last = 0.0;
  int freq_reads = 0;
  logic [31:0] word;
  logic [31:0] fails;
  bit up;

  void'($value$plusargs("role=%s", role));
  void'($value$plusargs("shape=%s", shape));
  void'($value$plusargs("at=%s", at));
  void'($value$plusargs("length=%d", length));
  void'($value$plusargs("target=%s", target));
  if (shape != "burst" && shape != "open") fail($sformatf("unknown disturbance %s", shape));
  if (at != "track") begin
    if (at.len() == 2 && at[0] == "w") window = at.substr(1, 1).atoi();
    if (window < 1 || window > FullDuplexWindow)
      fail($sformatf("+at=%s is neither track nor w1 to w4", at));
  end
  role_master = (role == "master");

  // Link up and steady, or the schedule in the window
  if (window == 0) begin
    startup_link_up(target, link_time);
    if (link_time < 0) begin
      startup_report(target);
      return;
    end
    startup_watch(SweepTrackDelay, -1, spent);
    startup_check(link_ok, "link_ok fell before the disturbance");
  end else begin
    startup_begin();
    waited = edge_count;
    while (int'(u_phy.state) != window && edge_count - waited < SweepWindowTimeout)
    startup_watch(1, -1, spent);
    if (int'(u_phy.state) != window)
      fail($sformatf("the PHY control never reached window %0d", window));
    startup_watch(SweepWindowOffset, -1, spent);
  end
  startup_read_counter(CNT_LINK_LOSS, losses_before);

  // Disturbance
  up = link_ok;
  rises_before = startup_rises;
  falls_before = startup_falls;
  far_rms = startup_far_rms();
  start = edge_count;
  finish = start + length;
  if (shape == "burst") begin
    burst_rms = far_rms * $pow(10.0, BurstAboveFarDb / 20.0);
    u_line.interference(length, burst_rms);
  end else u_line.open_cable(length);
  $display("%s: %s of %0d symbols at cycle %0d, PHY window %0d, link_ok %0b, burst rms %.4f",
           test_name, shape, length, start, int'(u_phy.state), up, burst_rms);

  // Loss on a link that is up
  if (up) begin
    startup_watch(4 * LossDetectTarget, 0, spent);
    if (startup_falls > falls_before) detect = startup_fall - start;
    startup_figure(target, "loss_detect_symbols", $sformatf("%0d", detect), "<= 2000",
                   detect >= 0 && detect <= LossDetectTarget);
    startup_check(detect >= 0, $sformatf(
                  "link_ok still high %0d symbols after the disturbance started", spent));
    startup_check(detect <= LossDetectTarget, $sformatf(
                  "link loss flagged %0d symbols after the disturbance started", detect));
  end

  // Nothing may raise link_ok while the line is disturbed
  if (edge_count < finish) startup_watch(finish - edge_count, -1, spent);
  false_rises = startup_rises - rises_before;
  startup_figure(target, "link_ok_rises_during", $sformatf("%0d", false_rises), "0",
                 false_rises == 0);
  startup_check(false_rises == 0, $sformatf(
                "link_ok rose %0d times while the line was disturbed", false_rises));

  // Relink. A link that was up counts from the start of the schedule that brings it back, which
  // must be the one running when the disturbance ended or the first one started after it. Where
  // the link was not yet up, the count starts when the disturbance ends.
  if (!up || detect >= 0) begin
    startup_watch(RelinkTimeout, 1, spent);
    if (link_ok && startup_rise >= finish) begin
      rise = startup_rise;
      after_end = rise - finish;
      if (up) begin
        reference = u_phy.start_before(rise);
        if (reference >= finish) reference = sweep_start_after(finish);
        relink = rise - reference;
      end else relink = after_end;
    end
  end
  restarts = sweep_starts_after(start);
  startup_read_counter(CNT_LINK_LOSS, losses_after);
  startup_read_counter(CNT_RETRAIN, retrains);
  apb_read(REG_TRAIN_FAIL, fails);
  apb_read(REG_FREQ, word);
  freq_ppm = real'($signed(word)) * FreqLsbPpm;
  if (rise >= 0)
    $display(
        "%s: link_ok back at %0d, %0d symbols after the end, %0d schedule starts, counted from %0d",
        test_name,
        rise,
        after_end,
        restarts,
        reference
    );

  startup_figure(target, up ? "relink_symbols" : "link_after_end_symbols", $sformatf("%0d", relink),
                 "<= 150000", relink >= 0 && relink <= StartupTarget);
  startup_figure(target, "symbols_after_end", $sformatf("%0d", after_end), "reported", 1'b1);
  startup_figure(target, "schedule_restarts", $sformatf("%0d", restarts), "reported", 1'b1);
  startup_figure(target, "link_losses", $sformatf("%0d", losses_after - losses_before),
                 up ? "1" : "0", losses_after - losses_before == (up ? 1 : 0));
  startup_figure(target, "retrains", $sformatf("%0d", retrains), up ? ">= 1" : "reported",
                 !up || retrains >= 1);
  startup_figure(target, "train_fail", $sformatf("0x%02h", fails[FAIL_W-1:0]), "reported", 1'b1);
  startup_figure(target, "freq_ppm", $sformatf("%.2f", freq_ppm), "reported", 1'b1);
  startup_check(rise >= 0 || false_rises > 0 || (up && detect < 0), $sformatf(
                "no link_ok within %0d symbols of the end of the disturbance", RelinkTimeout));
  startup_check(rise < 0 || relink <= StartupTarget, $sformatf(
                "link_ok %0d symbols after %s",
                relink,
                up ? string'("the schedule restart") : string'("the disturbance ended")
                ));
  startup_check(losses_after - losses_before == (up ? 1 : 0), $sformatf(
                "CNT_LINK_LOSS moved by %0d", losses_after - losses_before));
  startup_check(!up || retrains >= 1, "no retrain counted");

  // The link must then hold
  if (rise >= 0) begin
    falls_before = startup_falls;
    startup_watch_freq(SweepHold, freq_worst, freq_last, freq_reads);
    startup_check(startup_falls == falls_before, $sformatf(
                  "link_ok fell again within %0d symbols of the relink", SweepHold));
  end
  startup_check_freq(target, freq_worst, freq_last, freq_reads);
  startup_report(target);
endtask

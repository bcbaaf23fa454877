// Echo-only line in echo training: stops and zero runs of our transmitter, and the entry into window 1

// The echo is 2/3 x 761 = 507.3 LSB^2 at the ADC, and the noise with its rounding adds about 1.1 LSB^2.
// The entry cases send +1, -1, +1, ... through the same taps with other signs, which gives 25 LSB at every
// sample, 625 LSB^2. Their echo starts at lag 4, where the echo canceller document puts the head for codes
// near 0. At lag 1 the echo reaches the average before the 8-cycle hold-off of shift 0 ends, and the entry
// case would not test the hold-off.
localparam int QuietEchoTaps = 7;
localparam int QuietEntryLag = 4;
localparam int QuietEcho[QuietEchoTaps] = '{8, 19, 15, 9, 5, 2, 1};
localparam int QuietAlternateEcho[QuietEchoTaps] = '{8, -19, 15, 9, -5, 2, -1};
localparam real QuietNoiseRms = 1.0;
localparam real QuietAlternateNoiseRms = 0.5;
localparam real QuietEnergyLow = 470.0;
localparam real QuietEnergyHigh = 560.0;
localparam real QuietAlternateLow = 500.0;
localparam real QuietAlternateHigh = 900.0;

// Register defaults
localparam int QuietFarEndThresh = 400;
localparam int QuietMseShift = 7;

// A stop shorter than the 32 cycles of the activity span plus 128 settled cycles never raises tx_settled
localparam longint QuietSettleStop = 32 + 128;

localparam longint QuietBeforeStop = 2500;
localparam longint QuietAfterStop = 1500;
localparam longint QuietAcqLimit = 20000;

// Entry cases: silence in WAIT, and the echo's way into the energy average
localparam longint QuietWaitSilence = 200;
localparam longint QuietEchoArrival = 128;

// Dwells of the FFE gears 0 to 2 at their reset values
localparam longint QuietFfeGears = 16 * (128 + 256 + 256);
localparam longint QuietAcqMargin = 600;
localparam int QuietPollGap = 4;

// Line and averaging of the running case
int quiet_echo[QuietEchoTaps] = QuietEcho;
int quiet_echo_lag = 1;
real quiet_noise_rms = QuietNoiseRms;
int quiet_shift = QuietMseShift;

function automatic longint quiet_holdoff();
  return 8 * (64'd1 << quiet_shift);
endfunction

// Transmitter and ADC
// Both ports are forced from here. A run is exactly the asked number of zeros, between two nonzero
// symbols, so the random symbols on either side never lengthen it. Repeated runs have one nonzero
// symbol between them.
bit quiet_tx_on = 1'b0;
bit quiet_alternate = 1'b0;
int quiet_sign = -1;
int quiet_stop_request = 0;
int quiet_runs_request = 1;
int quiet_run_zeros = 0;
int quiet_zeros_left = 0;
int quiet_runs_left = 0;
bit quiet_resume_pending = 1'b0;
longint quiet_resume = -1;
longint unsigned quiet_tx_state = 0;
longint unsigned quiet_noise_state = 0;
int quiet_history[QuietEchoTaps + QuietEntryLag - 1];
real quiet_offset = 0.0;
sym_t quiet_tx = SYM_ZERO;
logic [ADC_W-1:0] quiet_adc = '0;

initial foreach (quiet_history[k]) quiet_history[k] = 0;

function automatic int quiet_nonzero(input longint unsigned state);
  return (scramble(state) & 64'h100) != 0 ? 1 : -1;
endfunction

// Leaky average of the line's energy as the sequencer document defines it, offset removed
longint quiet_accumulator = 0;
longint quiet_energy = 0;
longint quiet_energy_at_resume = -1;
bit quiet_measure = 1'b0;
longint quiet_energy_min = 0;
longint quiet_energy_sum = 0;
longint quiet_energy_count = 0;

// Interrupt watch
bit quiet_irq_watch = 1'b0;
longint quiet_irq_cycles = 0;
longint quiet_irq_first = -1;

always @(posedge clk) begin
  int value;
  real sample;
  int code;
  longint residual;
  longint energy_in;

  // Echo of the symbols already on the port, quiet_echo_lag cycles late
  for (int k = $size(quiet_history) - 1; k > 0; k--) quiet_history[k] = quiet_history[k-1];
  quiet_history[0] = from_sym(tx_symbol);
  sample = quiet_offset;
  for (int k = 0; k < QuietEchoTaps; k++)
    sample += real'(quiet_echo[k] * quiet_history[k + quiet_echo_lag - 1]);
  quiet_noise_state = step(step(quiet_noise_state));
  sample += quiet_noise_rms * gaussian(quiet_noise_state);
  code = $rtoi($floor(sample + 0.5));
  if (code > 511) code = 511;
  if (code < -512) code = -512;
  quiet_adc <= ADC_W'(code);

  residual = 4 * longint'($signed(adc_data)) - longint'($rtoi($floor(4.0 * quiet_offset + 0.5)));
  energy_in = residual * residual / 16;
  if (energy_in > 64'd1048575) energy_in = 64'd1048575;
  quiet_accumulator = quiet_accumulator - (quiet_accumulator >>> quiet_shift) + energy_in;
  quiet_energy = quiet_accumulator >>> quiet_shift;
  if (quiet_measure) begin
    if (quiet_energy_count == 0 || quiet_energy < quiet_energy_min) quiet_energy_min = quiet_energy;
    quiet_energy_sum += quiet_energy;
    quiet_energy_count++;
  end

  quiet_tx_state = step(quiet_tx_state);
  value = 0;
  if (quiet_stop_request > 0) begin
    value = quiet_nonzero(quiet_tx_state);
    quiet_run_zeros = quiet_stop_request;
    quiet_zeros_left = quiet_stop_request;
    quiet_runs_left = quiet_runs_request - 1;
    quiet_stop_request = 0;
    quiet_resume_pending = 1'b1;
  end else if (quiet_zeros_left > 0) begin
    quiet_zeros_left--;
  end else if (quiet_runs_left > 0) begin
    value = quiet_nonzero(quiet_tx_state);
    quiet_zeros_left = quiet_run_zeros;
    quiet_runs_left--;
  end else if (quiet_resume_pending) begin
    value = quiet_nonzero(quiet_tx_state);
    quiet_resume_pending = 1'b0;
    quiet_resume = edge_count;
    quiet_energy_at_resume = quiet_energy;
  end else if (quiet_tx_on) begin
    if (quiet_alternate) begin
      quiet_sign = -quiet_sign;
      value = quiet_sign;
    end else begin
      value = ternary(quiet_tx_state);
    end
  end
  quiet_tx <= to_sym(value);

  if (quiet_irq_watch && irq) begin
    if (quiet_irq_first < 0) quiet_irq_first = edge_count;
    quiet_irq_cycles++;
  end
end

string quiet_misses[$];

task automatic quiet_miss(input string reason);
  quiet_misses.push_back(reason);
  $display("%s: MISS %s", test_name, reason);
endtask

task automatic quiet_read_state(output seq_state_e state);
  logic [31:0] word;
  apb_read(REG_STATUS, word);
  state = seq_state_e'(word[STATUS_STATE_LSB+:STATUS_STATE_W]);
endtask

task automatic quiet_wait_state(input seq_state_e wanted, input longint limit, output longint entry);
  seq_state_e state;
  longint first = edge_count;
  quiet_read_state(state);
  while (state != wanted && edge_count - first < limit) begin
    wait_cycles(QuietPollGap);
    quiet_read_state(state);
  end
  if (state != wanted)
    fail($sformatf("%s after %0d cycles, waiting for %s", state.name(), limit, wanted.name()));
  entry = edge_count;
endtask

task automatic quiet_prepare();
  quiet_tx_state = 64'h0E17_0000_0000_0000 ^ longint'(seed);
  quiet_noise_state = 64'h0E17_5EED_0000_0000 ^ longint'(seed);
  quiet_tx_on = 1'b0;
  quiet_shift = QuietMseShift;
  force tx_symbol = quiet_tx;
endtask

task automatic quiet_defaults();
  apb_read_expect(REG_MSE_CFG, 32'(QuietMseShift));
  apb_read_expect(REG_FAR_END_THRESH, 32'(QuietFarEndThresh));
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TRAIN_FAIL));
endtask

// The model's average follows the new shift on the same edge as the sequencer's, give or take a cycle,
// which only matters while the line is silent.
task automatic quiet_set_shift(input int shift);
  apb_write(REG_MSE_CFG, 32'(shift));
  apb_read_expect(REG_MSE_CFG, 32'(shift));
  quiet_shift = shift;
endtask

task automatic quiet_master_start(input int shift, output int retrains);
  role_master = 1'b1;
  u_phy.free_run(1'b0, 1'b0);
  quiet_prepare();
  force adc_data = quiet_adc;
  apply_reset();
  apb_write(REG_CTRL, '0);
  quiet_defaults();
  if (shift != QuietMseShift) quiet_set_shift(shift);
  apb_write(REG_FREEZE, 32'((1 << LOOP_EC) | (1 << LOOP_BW)));
  startup_read_counter(CNT_RETRAIN, retrains);
  quiet_irq_watch = 1'b1;
endtask

task automatic quiet_measure_start();
  quiet_energy_min = 0;
  quiet_energy_sum = 0;
  quiet_energy_count = 0;
  quiet_measure = 1'b1;
endtask

// Mean and least model energy over the measured span against the case's premise
task automatic quiet_check_line(input string span, input real low, input real high, input longint floor,
                                input string floor_name);
  real mean;
  mean = real'(quiet_energy_sum) / real'(quiet_energy_count);
  $display("%s: line energy %.1f LSB^2 on average, %0d at least, %s", test_name, mean, quiet_energy_min,
           span);
  u_recorder.note("echo_energy_mean", $sformatf("%.1f", mean));
  u_recorder.note("echo_energy_min", $sformatf("%0d", quiet_energy_min));
  if (mean < low || mean > high)
    quiet_miss($sformatf("line energy %.1f LSB^2, the case needs %.0f to %.0f", mean, low, high));
  if (quiet_energy_min <= floor)
    quiet_miss($sformatf("line energy down to %0d LSB^2 while transmitting, %s is %0d", quiet_energy_min,
                         floor_name, floor));
endtask

task automatic quiet_check_clean(input string when);
  logic [31:0] fails;
  apb_read(REG_TRAIN_FAIL, fails);
  if (fails[FAIL_W-1:0] != '0) quiet_miss($sformatf("TRAIN_FAIL 0x%02h %s", fails[FAIL_W-1:0], when));
endtask

// `after` cycles from quiet_resume, then TRAIN_FAIL, the interrupt, CNT_RETRAIN and the state
task automatic quiet_finish(input seq_state_e train_state, input string reference, input longint after,
                            input int retrains_before);
  logic [31:0] fails;
  logic [31:0] word;
  int retrains;
  seq_state_e state;

  wait_cycles(after - (edge_count - quiet_resume));
  quiet_irq_watch = 1'b0;
  quiet_measure = 1'b0;

  apb_read(REG_TRAIN_FAIL, fails);
  apb_read(REG_IRQ_STATUS, word);
  startup_read_counter(CNT_RETRAIN, retrains);
  quiet_read_state(state);
  $display("%s: %s %0d cycles after %s, TRAIN_FAIL 0x%02h, CNT_RETRAIN %0d, irq high in %0d cycles",
           test_name, state.name(), after, reference, fails[FAIL_W-1:0], retrains,
           quiet_irq_cycles);
  if (quiet_irq_first >= 0)
    $display("%s: irq first high %0d cycles after %s", test_name, quiet_irq_first - quiet_resume, reference);
  u_recorder.note("train_fail", $sformatf("0x%02h", fails[FAIL_W-1:0]));
  u_recorder.note("retrains", $sformatf("%0d", retrains - retrains_before));
  if (fails[FAIL_W-1:0] != '0)
    quiet_miss($sformatf("TRAIN_FAIL 0x%02h with no far end on the line", fails[FAIL_W-1:0]));
  if (word[IRQ_TRAIN_FAIL]) quiet_miss($sformatf("IRQ_STATUS 0x%02h has TRAIN_FAIL", word[IRQ_W-1:0]));
  if (quiet_irq_cycles != 0)
    quiet_miss($sformatf("irq high in %0d cycles, first %0d cycles after %s", quiet_irq_cycles,
                         quiet_irq_first - quiet_resume, reference));
  if (retrains != retrains_before)
    quiet_miss($sformatf("CNT_RETRAIN went from %0d to %0d", retrains_before, retrains));
  if (state != train_state)
    quiet_miss($sformatf("%s at the end, %s expected", state.name(), train_state.name()));
endtask

task automatic quiet_verdict();
  if (quiet_misses.size() != 0) fail(join_checks(quiet_misses));
endtask

// Echo alone from the state entry for `stop_at` cycles, then `runs` runs of `stop` zeros, then `after`
// cycles of transmission, with no failure anywhere
task automatic quiet_run(input seq_state_e train_state, input longint entry, input int stop, input int runs,
                         input longint stop_at, input longint after, input int retrains_before);
  wait_cycles(quiet_holdoff() - (edge_count - entry));
  quiet_measure_start();
  wait_cycles(stop_at - (edge_count - entry));
  quiet_measure = 1'b0;
  quiet_check_clean("before the stop");
  quiet_check_line("from the hold-off to the stop", QuietEnergyLow, QuietEnergyHigh,
                   longint'(QuietFarEndThresh / 2), "FAR_END_THRESH / 2");

  if (stop > 0) begin
    quiet_runs_request = runs;
    quiet_stop_request = stop;
    wait (quiet_resume >= 0);
    $display("%s: %0d x %0d zeros, transmitting again from cycle %0d with the line energy at %0d LSB^2",
             test_name, runs, stop, quiet_resume, quiet_energy_at_resume);
    u_recorder.note("energy_at_resume", $sformatf("%0d", quiet_energy_at_resume));
    if (stop < QuietSettleStop && quiet_energy_at_resume >= longint'(QuietFarEndThresh / 2))
      quiet_miss($sformatf("line energy %0d LSB^2 when the transmitter resumed, not below %0d",
                           quiet_energy_at_resume, QuietFarEndThresh / 2));
  end else begin
    quiet_resume = edge_count;
  end
  quiet_finish(train_state, "the resume", after, retrains_before);
  quiet_verdict();
endtask

// Our transmitter on for 200 symbols, then training, which enters window 1 at once
task automatic quiet_window1_start(output longint entry);
  quiet_tx_on = 1'b1;
  wait_cycles(200);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  quiet_wait_state(SEQ_ECHO_TRAIN, 100, entry);
endtask

// Master: window 1 started from SEQ_IDLE with our transmitter on, echo and wander loops frozen
task automatic test_quiet_window1(input int stop, input int runs, input int shift, input longint stop_at,
                                  input longint after);
  longint entry;
  int retrains;

  quiet_master_start(shift, retrains);
  $display("%s: master, window 1 on the echo alone at MSE_CFG.SHIFT %0d, %0d run(s) of %0d zeros", test_name,
           shift, runs, stop);

  quiet_window1_start(entry);
  quiet_run(SEQ_ECHO_TRAIN, entry, stop, runs, stop_at, after, retrains);
endtask

// Master: training started on a silent line waits in SEQ_WAIT, then our transmitter starts window 1 on
// +1, -1, +1, ... The average meets the echo only after the entry, which at shift 0 is later than the
// hold-off.
task automatic test_quiet_entry(input int shift, input longint after);
  longint entry;
  int retrains;
  seq_state_e state;

  quiet_master_start(shift, retrains);
  quiet_echo = QuietAlternateEcho;
  quiet_echo_lag = QuietEntryLag;
  quiet_noise_rms = QuietAlternateNoiseRms;
  quiet_alternate = 1'b1;
  $display("%s: master, window 1 entered on alternating symbols at MSE_CFG.SHIFT %0d", test_name, shift);

  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  quiet_wait_state(SEQ_WAIT, 100, entry);
  wait_cycles(QuietWaitSilence);
  quiet_read_state(state);
  if (state != SEQ_WAIT) fail($sformatf("%s on the silent line, SEQ_WAIT expected", state.name()));
  quiet_check_clean("on the silent line");

  quiet_tx_on = 1'b1;
  quiet_resume = edge_count;
  quiet_energy_at_resume = quiet_energy;
  quiet_wait_state(SEQ_ECHO_TRAIN, 100, entry);
  $display("%s: transmitting from cycle %0d with the line energy at %0d LSB^2, ECHO_TRAIN read %0d cycles on",
           test_name, quiet_resume, quiet_energy_at_resume, entry - quiet_resume);
  if (quiet_energy_at_resume >= longint'(QuietFarEndThresh / 2))
    quiet_miss($sformatf("line energy %0d LSB^2 when the transmitter started, not below %0d",
                         quiet_energy_at_resume, QuietFarEndThresh / 2));

  wait_cycles(QuietEchoArrival - (edge_count - quiet_resume));
  quiet_measure_start();
  quiet_finish(SEQ_ECHO_TRAIN, "the start", after, retrains);
  quiet_check_line($sformatf("from %0d cycles after the start to the end", QuietEchoArrival),
                   QuietAlternateLow, QuietAlternateHigh, longint'(QuietFarEndThresh), "FAR_END_THRESH");
  quiet_verdict();
endtask

// Master: window 1 on random symbols alone. At shifts 4 and 5 the short average of the seven-tap echo
// dips below FAR_END_THRESH / 2 now and then, with the transmit density well above one half.
task automatic test_quiet_swing(input int shift, input longint after);
  longint entry;
  int retrains;

  quiet_master_start(shift, retrains);
  $display("%s: master, window 1 on the echo alone at MSE_CFG.SHIFT %0d, random symbols only", test_name,
           shift);

  quiet_window1_start(entry);
  wait_cycles(quiet_holdoff() - (edge_count - entry));
  quiet_measure_start();
  quiet_resume = edge_count;
  quiet_finish(SEQ_ECHO_TRAIN, "the hold-off", after, retrains);
  quiet_check_line("from the hold-off to the end", QuietEnergyLow, QuietEnergyHigh, 0, "zero");
  if (quiet_energy_min >= longint'(QuietFarEndThresh / 2))
    quiet_miss($sformatf("line energy never below %0d LSB^2, so the case has no dip", QuietFarEndThresh / 2));
  quiet_verdict();
endtask

// Slave: acquisition on the line model with the far end on, then the echo alone in HOLDOVER
task automatic test_quiet_holdover(input int stop);
  longint entry;
  int retrains;

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  role_master = 1'b0;
  u_line.load_profile(profile_path);
  quiet_offset = u_line.adc_offset * 512.0;
  u_phy.free_run(1'b0, 1'b1);
  quiet_prepare();
  apply_reset();
  quiet_defaults();
  startup_read_counter(CNT_RETRAIN, retrains);
  quiet_irq_watch = 1'b1;
  $display("%s: slave on %s, HOLDOVER on the echo alone, stop of %0d symbols", test_name,
           u_line.profile_name, stop);

  // ACQ_DD is done once the FFE gears have run, which restart on its entry
  quiet_wait_state(SEQ_ACQ_DD, QuietAcqLimit, entry);
  wait_cycles(QuietFfeGears + QuietAcqMargin);

  apb_write(REG_FREEZE, 32'((1 << LOOP_EC) | (1 << LOOP_BW)));
  u_phy.free_run(1'b0, 1'b0);
  force adc_data = quiet_adc;
  quiet_tx_on = 1'b1;
  quiet_wait_state(SEQ_HOLDOVER, 100, entry);
  quiet_run(SEQ_HOLDOVER, entry, stop, 1, QuietBeforeStop, QuietAfterStop, retrains);
endtask

task automatic test_quiet(input string name);
  int stop = 0;
  int runs = 1;
  int shift = QuietMseShift;
  longint stop_at = QuietBeforeStop;
  longint after = QuietAfterStop;
  void'($value$plusargs("stop=%d", stop));
  void'($value$plusargs("runs=%d", runs));
  void'($value$plusargs("mse_shift=%d", shift));
  void'($value$plusargs("stop_at=%d", stop_at));
  void'($value$plusargs("after=%d", after));
  case (name)
    "quiet_holdover": test_quiet_holdover(stop);
    "quiet_entry": test_quiet_entry(shift, after);
    "quiet_swing": test_quiet_swing(shift, after);
    default: test_quiet_window1(stop, runs, shift, stop_at, after);
  endcase
endtask

// Echo-only line in echo training, with a stop of our transmitter

// The echo is 2/3 x 761 = 507.3 LSB^2 at the ADC, and the noise with its rounding adds about 1.1 LSB^2
localparam int QuietEchoTaps = 7;
localparam int QuietEcho[QuietEchoTaps] = '{8, 19, 15, 9, 5, 2, 1};
localparam real QuietNoiseRms = 1.0;
localparam real QuietEnergyLow = 470.0;
localparam real QuietEnergyHigh = 560.0;

// Register defaults and the hold-off of echo_quiet at MSE_CFG.SHIFT = 7
localparam int QuietFarEndThresh = 400;
localparam int QuietMseShift = 7;
localparam longint QuietHoldoff = 8 * (64'd1 << QuietMseShift);

// A stop shorter than the 32 cycles of the activity span plus 128 settled cycles never raises tx_settled
localparam longint QuietSettleStop = 32 + 128;

localparam longint QuietBeforeStop = 2500;
localparam longint QuietAfterStop = 1500;
localparam longint QuietAcqLimit = 20000;

// Dwells of the FFE gears 0 to 2 at their reset values
localparam longint QuietFfeGears = 16 * (128 + 256 + 256);
localparam longint QuietAcqMargin = 600;
localparam int QuietPollGap = 4;

// Transmitter and ADC
// Both ports are forced from here. A stop is exactly the asked number of zeros, between two nonzero
// symbols, so the random symbols on either side never lengthen it.
bit quiet_tx_on = 1'b0;
int quiet_stop_request = 0;
int quiet_zeros_left = 0;
bit quiet_resume_pending = 1'b0;
longint quiet_resume = -1;
longint unsigned quiet_tx_state = 0;
longint unsigned quiet_noise_state = 0;
int quiet_history[QuietEchoTaps];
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

  // Echo of the symbols already on the port, one cycle late
  for (int k = QuietEchoTaps - 1; k > 0; k--) quiet_history[k] = quiet_history[k-1];
  quiet_history[0] = from_sym(tx_symbol);
  sample = quiet_offset;
  for (int k = 0; k < QuietEchoTaps; k++) sample += real'(QuietEcho[k] * quiet_history[k]);
  quiet_noise_state = step(step(quiet_noise_state));
  sample += QuietNoiseRms * gaussian(quiet_noise_state);
  code = $rtoi($floor(sample + 0.5));
  if (code > 511) code = 511;
  if (code < -512) code = -512;
  quiet_adc <= ADC_W'(code);

  residual = 4 * longint'($signed(adc_data)) - longint'($rtoi($floor(4.0 * quiet_offset + 0.5)));
  energy_in = residual * residual / 16;
  if (energy_in > 64'd1048575) energy_in = 64'd1048575;
  quiet_accumulator = quiet_accumulator - quiet_accumulator / 128 + energy_in;
  quiet_energy = quiet_accumulator / 128;
  if (quiet_measure) begin
    if (quiet_energy_count == 0 || quiet_energy < quiet_energy_min) quiet_energy_min = quiet_energy;
    quiet_energy_sum += quiet_energy;
    quiet_energy_count++;
  end

  quiet_tx_state = step(quiet_tx_state);
  value = 0;
  if (quiet_stop_request > 0) begin
    value = quiet_nonzero(quiet_tx_state);
    quiet_zeros_left = quiet_stop_request;
    quiet_stop_request = 0;
    quiet_resume_pending = 1'b1;
  end else if (quiet_zeros_left > 0) begin
    quiet_zeros_left--;
  end else if (quiet_resume_pending) begin
    value = quiet_nonzero(quiet_tx_state);
    quiet_resume_pending = 1'b0;
    quiet_resume = edge_count;
    quiet_energy_at_resume = quiet_energy;
  end else if (quiet_tx_on) begin
    value = ternary(quiet_tx_state);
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
  force tx_symbol = quiet_tx;
endtask

task automatic quiet_defaults();
  apb_read_expect(REG_MSE_CFG, 32'(QuietMseShift));
  apb_read_expect(REG_FAR_END_THRESH, 32'(QuietFarEndThresh));
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TRAIN_FAIL));
endtask

// Echo alone for QuietBeforeStop cycles from the state entry, the stop, then QuietAfterStop cycles of
// transmission, with no failure anywhere
task automatic quiet_run(input seq_state_e train_state, input longint entry, input int stop,
                         input int retrains_before);
  logic [31:0] fails;
  logic [31:0] word;
  int retrains;
  seq_state_e state;
  real mean;

  wait_cycles(QuietHoldoff - (edge_count - entry));
  quiet_measure = 1'b1;
  wait_cycles(QuietBeforeStop - (edge_count - entry));
  quiet_measure = 1'b0;
  apb_read(REG_TRAIN_FAIL, fails);
  if (fails[FAIL_W-1:0] != '0)
    quiet_miss($sformatf("TRAIN_FAIL 0x%02h before the stop", fails[FAIL_W-1:0]));

  mean = real'(quiet_energy_sum) / real'(quiet_energy_count);
  $display("%s: line energy %.1f LSB^2 on average, %0d at least, from the hold-off to the stop", test_name,
           mean, quiet_energy_min);
  u_recorder.note("echo_energy_mean", $sformatf("%.1f", mean));
  u_recorder.note("echo_energy_min", $sformatf("%0d", quiet_energy_min));
  if (mean < QuietEnergyLow || mean > QuietEnergyHigh)
    quiet_miss($sformatf("line energy %.1f LSB^2, the case needs %.0f to %.0f", mean, QuietEnergyLow,
                         QuietEnergyHigh));
  if (quiet_energy_min <= longint'(QuietFarEndThresh / 2))
    quiet_miss($sformatf("line energy down to %0d LSB^2 while transmitting, FAR_END_THRESH / 2 is %0d",
                         quiet_energy_min, QuietFarEndThresh / 2));

  if (stop > 0) begin
    quiet_stop_request = stop;
    wait (quiet_resume >= 0);
    $display("%s: %0d zeros, transmitting again from cycle %0d with the line energy at %0d LSB^2",
             test_name, stop, quiet_resume, quiet_energy_at_resume);
    u_recorder.note("energy_at_resume", $sformatf("%0d", quiet_energy_at_resume));
    if (stop < QuietSettleStop && quiet_energy_at_resume >= longint'(QuietFarEndThresh / 2))
      quiet_miss($sformatf("line energy %0d LSB^2 when the transmitter resumed, not below %0d",
                           quiet_energy_at_resume, QuietFarEndThresh / 2));
  end else begin
    quiet_resume = edge_count;
  end
  wait_cycles(QuietAfterStop - (edge_count - quiet_resume));
  quiet_irq_watch = 1'b0;

  apb_read(REG_TRAIN_FAIL, fails);
  apb_read(REG_IRQ_STATUS, word);
  startup_read_counter(CNT_RETRAIN, retrains);
  quiet_read_state(state);
  $display("%s: %s %0d cycles after the resume, TRAIN_FAIL 0x%02h, CNT_RETRAIN %0d, irq high in %0d cycles",
           test_name, state.name(), QuietAfterStop, fails[FAIL_W-1:0], retrains,
           quiet_irq_cycles);
  if (quiet_irq_first >= 0)
    $display("%s: irq first high %0d cycles after the resume", test_name, quiet_irq_first - quiet_resume);
  u_recorder.note("train_fail", $sformatf("0x%02h", fails[FAIL_W-1:0]));
  u_recorder.note("retrains", $sformatf("%0d", retrains - retrains_before));
  if (fails[FAIL_W-1:0] != '0)
    quiet_miss($sformatf("TRAIN_FAIL 0x%02h with no far end on the line", fails[FAIL_W-1:0]));
  if (word[IRQ_TRAIN_FAIL]) quiet_miss($sformatf("IRQ_STATUS 0x%02h has TRAIN_FAIL", word[IRQ_W-1:0]));
  if (quiet_irq_cycles != 0)
    quiet_miss($sformatf("irq high in %0d cycles, first %0d cycles after the resume", quiet_irq_cycles,
                         quiet_irq_first - quiet_resume));
  if (retrains != retrains_before)
    quiet_miss($sformatf("CNT_RETRAIN went from %0d to %0d", retrains_before, retrains));
  if (state != train_state)
    quiet_miss($sformatf("%s at the end, %s expected", state.name(), train_state.name()));
  if (quiet_misses.size() != 0) fail(join_checks(quiet_misses));
endtask

// Master: window 1 started from SEQ_IDLE with our transmitter on, echo and wander loops frozen
task automatic test_quiet_window1(input int stop);
  longint entry;
  int retrains;

  role_master = 1'b1;
  u_phy.free_run(1'b0, 1'b0);
  quiet_prepare();
  force adc_data = quiet_adc;
  apply_reset();
  apb_write(REG_CTRL, '0);
  quiet_defaults();
  apb_write(REG_FREEZE, 32'((1 << LOOP_EC) | (1 << LOOP_BW)));
  startup_read_counter(CNT_RETRAIN, retrains);
  quiet_irq_watch = 1'b1;
  $display("%s: master, window 1 on the echo alone, stop of %0d symbols", test_name, stop);

  quiet_tx_on = 1'b1;
  wait_cycles(200);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  quiet_wait_state(SEQ_ECHO_TRAIN, 100, entry);
  quiet_run(SEQ_ECHO_TRAIN, entry, stop, retrains);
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
  quiet_run(SEQ_HOLDOVER, entry, stop, retrains);
endtask

task automatic test_quiet(input string name);
  int stop = 0;
  void'($value$plusargs("stop=%d", stop));
  if (name == "quiet_holdover") test_quiet_holdover(stop);
  else test_quiet_window1(stop);
endtask

// Echo canceller unit tests, included in dfy_ec_tb

// Convergence on a known echo through the default training gears, with illegal transmit codes
task automatic test_train();
  gear_table_t gears;
  longint values[TAPS];
  real erle;
  real tap_error;

  gears = gear_defaults(SCHED_EC_TRAIN);
  tx_on = 1'b1;
  illegal_per_mille = 5;
  noise_rms = 0.5;
  residual_source = RES_ECHO;
  tick(2 * TAPS);

  for (int g = 0; g < GEAR_COUNT; g++) begin
    int dwell;
    dwell = int'(gears[g].dwell) << DWELL_UNIT_LOG2;
    if (dwell == 0) dwell = 8192;
    set_mode(MODE_TRAIN, int'(gears[g].shift));
    start_measure();
    tick(dwell);
    measure = 1'b0;
    $display("ec_train: gear %0d shift %0d for %0d cycles: ERLE %0.1f dB, tap error %0.1f dB", g,
             gears[g].shift, dwell, erle_db(), tap_error_db());
  end

  erle = erle_db();
  tap_error = tap_error_db();
  read_taps(values);
  tick(4);
  $display("ec_train: final ERLE %0.1f dB, tap error %0.1f dB, %0d illegal codes sent, %0d flagged",
           erle, tap_error, illegal_sent, illegal_seen);
  if (erle < 40.0) fail($sformatf("ERLE %0.1f dB below 40 dB", erle));
  if (tap_error > -35.0) fail($sformatf("tap error %0.1f dB above -35 dB", tap_error));
  if (illegal_sent == 0 || illegal_seen != illegal_sent) fail("illegal codes not all flagged");
  if (sat_count != 0) fail("saturation while training");
endtask

// DR-6: tracking gears at the largest gain and the longest loop delay (main tap 15)
task automatic track_run(input int shift, input string label);
  real erle;
  longint paired_before;
  restart_pulse();
  tick(TAPS + 4);
  sat_count = 0;
  paired_before = paired_count;
  pair_check = 1'b1;
  set_mode(MODE_TRACK_FD, shift);
  tick(10000);
  start_measure();
  tick(4000);
  measure = 1'b0;
  pair_check = 1'b0;
  erle = erle_db();
  $display(
      "ec_track: %s shift %0d at gain %0.2f, main tap %0d: ERLE %0.1f dB, %0d saturations, %0d errors paired with their samples",
      label, shift, err_gain, cfg_bus.ffe.main_pos, erle, sat_count, paired_count - paired_before);
  if (erle < 40.0) fail($sformatf("%s: ERLE %0.1f dB below 40 dB", label, erle));
  if (sat_count != 0) fail($sformatf("%s: saturation", label));
  set_mode(MODE_HOLD, 0);
endtask

task automatic test_track();
  gear_table_t gears;
  gear_table_t training;
  gears = gear_defaults(SCHED_EC_TRACK);
  training = gear_defaults(SCHED_EC_TRAIN);
  tx_on = 1'b1;
  residual_source = RES_ECHO;
  err_gain = MaxGain;
  err_noise_rms = 8.0;
  bubble_per_mille = 30;
  cfg_bus.ffe.main_pos = '1;
  tick(2 * TAPS);
  track_run(int'(gears[0].shift), "top tracking gear");
  track_run(11, "smallest allowed shift");

  // Training top gear at its gain of one, for comparison
  err_gain = 1.0;
  restart_pulse();
  sat_count = 0;
  set_mode(MODE_TRAIN, int'(training[0].shift));
  tick(4000);
  start_measure();
  tick(2000);
  measure = 1'b0;
  $display("ec_track: training top gear shift %0d: ERLE %0.1f dB, %0d saturations",
           training[0].shift, erle_db(), sat_count);
  if (erle_db() < 40.0 || sat_count != 0) fail("training top gear");
endtask

// Every estimate since direct_from was compared with the direct form, or held back after a load
task automatic expect_direct_covered(input longint checked_before, input longint held_before);
  if (direct_checked - checked_before + direct_held - held_before <
      now - direct_from - LAT_FE_ECHO - 2) begin
    fail("direct-form check skipped samples");
  end
endtask

// DR-4: estimate against the direct form with shifted taps across forward and backward slips
task automatic slip_static(input int bulk);
  int gaps[8] = '{1, 2, 3, 5, 17, 60, 90, 150};
  longint last_slip[2];
  longint checked_before;
  longint held_before;
  int slips;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_W'(bulk);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = 1'b1;
  tx_on = 1'b1;
  illegal_per_mille = 20;
  tick(2);
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(1 << 18)) - (1 << 17);
    force_tap(k, direct_w[k]);
  end
  tick(TAPS + 4);
  checked_before = direct_checked;
  held_before = direct_held;
  direct_from = now;
  direct_check = 1'b1;

  slips = 0;
  // Random directions; a slip waits until the last one in its direction is 128 cycles old
  last_slip[0] = now - 128;
  last_slip[1] = now - 128;
  for (int i = 0; i < 60; i++) begin
    int dir;
    dir = int'($urandom_range(1));
    if (now - last_slip[dir] < 128) tick(int'(128 - (now - last_slip[dir])));
    last_slip[dir] = now;
    slip(dir == 1);
    slips++;
    tick(gaps[$urandom_range(7)]);
  end
  // Slips in the slave role change nothing
  timing_bus.role_master = 1'b0;
  tick(1);
  for (int i = 0; i < 6; i++) begin
    slip($urandom_range(1) == 1);
    tick(gaps[$urandom_range(7)]);
  end
  timing_bus.role_master = 1'b1;
  // Back-to-back pairs
  tick(128);
  slip(1'b1);
  slip(1'b0);
  tick(128);
  slip(1'b0);
  slip(1'b1);
  slips += 4;
  tick(TAPS + 8);
  direct_check = 1'b0;
  $display("ec_slip: bulk %0d: %0d master slips, %0d estimates equal to the direct form", bulk,
           slips, direct_checked - checked_before);
  expect_direct_covered(checked_before, held_before);
endtask

task automatic test_slip();
  real   erle;
  string direction;
  slip_static(int'(EC_BULK_DEF));
  slip_static(0);
  slip_static((1 << EC_BULK_W) - 1);

  // Slips while adapting, with the echo moving as the sampled echo does
  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  for (int j = 62; j < EchoLen; j++) echo_resp[j] = 0.0;
  illegal_per_mille = 0;
  noise_rms = 0.25;
  residual_source = RES_ECHO;
  tick(TAPS);
  set_mode(MODE_TRAIN, 7);
  tick(3000);
  set_mode(MODE_TRAIN, 10);
  tick(3000);
  echo_follows_slips = 1'b1;
  for (int i = 0; i < 8; i++) begin
    // Net position stays within one tap of the start, so the echo head stays inside
    slip(i % 2 == 0);
    tick(5);
    start_measure();
    tick(600);
    measure = 1'b0;
    erle = erle_db();
    direction = (i % 2 == 0) ? "forward" : "backward";
    $display("ec_slip: adapting, %s slip %0d: ERLE %0.1f dB over the next 600 samples", direction,
             i, erle);
    if (erle < 40.0) fail($sformatf("ERLE %0.1f dB after a slip", erle));
  end
  echo_follows_slips = 1'b0;
  load_echo(1.0);
endtask

// g after a number of leak visits with no step: G loses floor(g / 2^shift) in its own LSBs
function automatic longint gain_after_visits(input longint start, input int leak_shift,
                                             input longint visits);
  longint accumulator;
  accumulator = start <<< EC_TAIL_GAIN_EXTRA;
  for (longint v = 0; v < visits; v++) begin
    accumulator -= (accumulator >>> EC_TAIL_GAIN_EXTRA) >>> leak_shift;
  end
  return accumulator >>> EC_TAIL_GAIN_EXTRA;
endfunction

// Leakage drift: zero error decays every tap toward zero, and g 4096 times more slowly; random
// error stays bounded
task automatic test_leak();
  longint values[TAPS];
  longint previous[TAPS];
  longint gain;
  longint gain_previous;
  longint gain_start;
  longint gain_low;
  longint gain_high;
  longint start_cycle;
  longint visits;
  longint peak;
  longint block_peak[6];
  longint bound;
  int leak_shift;

  tx_on = 1'b1;
  residual_source = RES_ZERO;
  set_tail(dfy_tb_pkg::ec_tail_word(150.0e3));
  set_mode(MODE_TRAIN, 7);
  for (int k = 0; k < TAPS; k++) begin
    force_tap(k, longint'($urandom_range(1 << 23)) - (1 << 22));
  end
  force_tap(EC_TAIL_INDEX, -longint'($urandom_range(1 << 22)) - 1);
  set_leak(3, 1);
  read_taps(previous);
  read_tail(gain_previous);
  start_cycle = now;
  gain_start = gain_previous;
  peak = 0;
  for (int k = 0; k < TAPS; k++) begin
    longint magnitude;
    magnitude = previous[k] < 0 ? -previous[k] : previous[k];
    if (magnitude > peak) peak = magnitude;
  end
  for (int round = 0; round < 16; round++) begin
    tick(800);
    read_taps(values);
    for (int k = 0; k < TAPS; k++) begin
      longint now_abs;
      longint was_abs;
      now_abs = values[k] < 0 ? -values[k] : values[k];
      was_abs = previous[k] < 0 ? -previous[k] : previous[k];
      if (now_abs > was_abs) fail($sformatf("tap %0d grew under leakage alone", k));
      if ((values[k] < 0) != (previous[k] < 0) && values[k] != 0) fail("leakage changed a sign");
      previous[k] = values[k];
    end
    read_tail(gain);
    if (gain < gain_previous || gain > 0) begin
      fail($sformatf("g %0d then %0d under leakage alone", gain_previous, gain));
    end
    gain_previous = gain;
  end
  for (int k = 0; k < TAPS; k++) begin
    if (values[k] < 0 || values[k] > 7) fail($sformatf("tap %0d left at %0d", k, values[k]));
  end
  // One visit of g per 81 cycles between the two snapshots of g
  visits = (now - start_cycle) / (TAPS + 1);
  gain_low = gain_after_visits(gain_start, 3, visits - 2);
  gain_high = gain_after_visits(gain_start, 3, visits + 2);
  if (gain < gain_low || gain > gain_high) begin
    fail($sformatf("g %0d after about %0d visits, expected %0d to %0d", gain, visits, gain_low,
                   gain_high));
  end
  $display(
      "ec_leak: zero error, leak shift 3 every cycle: largest tap %0d decayed to 0..7, g %0d to %0d after about %0d visits (expected %0d to %0d)",
      peak, gain_start, gain, visits, gain_low, gain_high);
  set_tail(32'h0);

  // Random error: random walk of every tap against leakage
  restart_pulse();
  leak_shift = 4;
  set_leak(leak_shift, 1);
  set_mode(MODE_TRAIN, 8);
  residual_source = RES_RANDOM;
  random_residual = 127;
  // B = 2^shift (N D + 1) with N = 81 cycles between visits and D = 508 for ±127 at shift 8
  bound = (longint'(1) << leak_shift) * ((longint'(TAPS) + 1) * 127 * 4 + 1);
  for (int b = 0; b < 6; b++) begin
    block_peak[b] = 0;
    for (int c = 0; c < 5000; c++) begin
      tick(1);
      for (int k = 0; k < TAPS; k++) begin
        longint v;
        v = model_coef[k] < 0 ? -model_coef[k] : model_coef[k];
        if (v > block_peak[b]) block_peak[b] = v;
      end
    end
  end
  read_taps(values);
  $display(
      "ec_leak: random error, leak shift %0d every cycle: block peaks %0d %0d %0d %0d %0d %0d, bound %0d",
      leak_shift, block_peak[0], block_peak[1], block_peak[2], block_peak[3], block_peak[4],
      block_peak[5], bound);
  for (int b = 0; b < 6; b++) if (block_peak[b] > bound) fail("drift beyond the leakage bound");
  if (block_peak[5] > 2 * block_peak[1]) fail("drift keeps growing under leakage");
  set_leak(0, 256);
endtask

// Freeze and HOLD keep every tap and stop leakage; adaptation resumes afterwards
task automatic test_freeze();
  longint taps_before[TAPS];
  longint taps_after[TAPS];
  longint gain_before;
  longint gain_after;
  real erle;

  tx_on = 1'b1;
  residual_source = RES_ECHO;
  noise_rms = 0.5;
  set_tail(dfy_tb_pkg::ec_tail_word(150.0e3));
  set_leak(10, 1);
  set_mode(MODE_TRAIN, 8);
  tick(3000);
  loop_bus.freeze = 1'b1;
  tick(1);
  read_taps(taps_before);
  read_tail(gain_before);
  tick(4000);
  read_taps(taps_after);
  read_tail(gain_after);
  expect_taps_equal(taps_before, taps_after, "freeze");
  if (gain_after != gain_before) fail($sformatf("freeze: g %0d then %0d", gain_before, gain_after));
  loop_bus.freeze = 1'b0;
  set_mode(MODE_HOLD, 8);
  tick(1);
  read_taps(taps_before);
  read_tail(gain_before);
  tick(3000);
  read_taps(taps_after);
  read_tail(gain_after);
  expect_taps_equal(taps_before, taps_after, "HOLD");
  if (gain_after != gain_before) fail($sformatf("HOLD: g %0d then %0d", gain_before, gain_after));
  set_mode(MODE_TRAIN, 8);
  tick(3000);
  start_measure();
  tick(2000);
  measure = 1'b0;
  erle = erle_db();
  read_taps(taps_after);
  $display(
      "ec_freeze: taps and g held over 4000 frozen and 3000 HOLD cycles, ERLE %0.1f dB after release",
      erle);
  if (erle < 40.0) fail("no convergence after release");

  // Force of the tap under the leak pointer during a freeze that starts at a zero count
  residual_source = RES_ZERO;
  set_leak(8, 256);
  tick(300);
  freeze_force_case(-300001, 2, -1, -300001 - (-300001 >>> 8),
                    "force two cycles before the release");
  freeze_force_case(-300001, 0, -1, -300001, "force in the last frozen cycle");
  freeze_force_case(654321, 5, -1, 654321 - (654321 >>> 8), "force five cycles before the release");
  freeze_force_case(-300001, 3, 100, -300001, "force of index 100 in the last frozen cycle");
  $display("ec_freeze: forces of the leaked tap during a freeze leave the specified leak amount");
  residual_source = RES_ECHO;
  set_leak(0, 256);
endtask

// The amount is read again in every frozen cycle, and every force clears the next one, also to an
// index past the taps. With a zero error the first adaptation cycle after the freeze leaks the forced
// tap by value >> shift, or by nothing when a force came in the last frozen cycle.
task automatic freeze_force_case(input longint value, input int frozen_after, input int late_index,
                                 input longint expected, input string what);
  int index;

  // The count reaches zero with a tap, not g, under the pointer
  do tick(1); while (u_model.leak_count != 0 || u_model.leak_ptr >= TAPS);
  loop_bus.freeze = 1'b1;
  index = u_model.leak_ptr;
  tick(20);
  force_tap(index, value);
  tick(frozen_after);
  if (late_index >= 0) force_tap(late_index, 777);
  loop_bus.freeze = 1'b0;
  tick(1);
  if (u_model.leak_ptr == index) fail($sformatf("%s: no leak step after the freeze", what));
  expect_tap(index, expected, $sformatf("freeze, %s", what));
endtask

// DR-8: a long transmitter-off window leaves the taps unchanged, leakage included
task automatic test_tx_off();
  longint taps_before[TAPS];
  longint taps_after[TAPS];
  longint gain_before;
  longint gain_after;
  int changed;

  tx_on = 1'b1;
  residual_source = RES_ECHO;
  set_tail(dfy_tb_pkg::ec_tail_word(150.0e3));
  set_leak(6, 1);
  set_mode(MODE_TRAIN, 8);
  tick(4000);
  tx_on = 1'b0;
  residual_source = RES_RANDOM;
  random_residual = 64;
  tick(TX_ACTIVE_WINDOW + 8);
  if (cfg_bus.tx_active) fail("transmit activity did not drop");
  read_taps(taps_before);
  read_tail(gain_before);
  tick(30000);
  read_taps(taps_after);
  read_tail(gain_after);
  expect_taps_equal(taps_before, taps_after, "transmitter off");
  if (gain_after != gain_before) begin
    fail($sformatf("transmitter off: g %0d then %0d", gain_before, gain_after));
  end
  tx_on = 1'b1;
  tick(200);
  read_taps(taps_after);
  read_tail(gain_after);
  changed = 0;
  for (int k = 0; k < TAPS; k++) if (taps_after[k] != taps_before[k]) changed++;
  $display(
      "ec_tx_off: taps and g unchanged over 30000 cycles with the transmitter off, %0d taps moved after it resumed, g %0d then %0d",
      changed, gain_before, gain_after);
  if (changed == 0) fail("adaptation did not resume");
  set_leak(0, 256);
endtask

// A force wins over the update, the leak step, the slip shift and the restart of its tap
task automatic expect_tap(input int index, input longint value, input string what);
  longint values[TAPS];
  read_taps(values);
  if (values[index] != value) begin
    fail($sformatf("%s: tap %0d reads %0d, expected %0d", what, index, values[index], value));
  end
endtask

task automatic test_force();
  int index;
  longint value;
  longint expected;

  tx_on = 1'b1;
  residual_source = RES_ECHO;
  set_leak(5, 1);
  set_mode(MODE_TRAIN, 9);
  tick(1000);
  for (int i = 0; i < 40; i++) begin
    index = int'($urandom_range(TAPS - 1));
    case (i % 4)
      0: value = longint'($signed($urandom));
      1: value = longint'($urandom_range(1 << 20)) - (1 << 19);
      2: value = CoefMax + 5;
      default: value = -longint'($urandom_range(1 << 22));
    endcase
    expected = (value > CoefMax) ? CoefMax : (value < CoefMin) ? CoefMin : value;
    force_tap(index, value);
    // The snapshot of the next cycle holds the forced value
    expect_tap(index, expected, "force against update");
  end

  // Force in the cycle of a restart
  loop_bus.restart = 1'b1;
  force_tap(5, 4242);
  loop_bus.restart = 1'b0;
  expect_tap(5, 4242, "force against restart");

  // Force in the cycle the slip shifts the taps
  timing_bus.role_master = 1'b1;
  tick(200);
  slip(1'b1);
  tick(LAT_AFE_NOMINAL + LAT_FE_ECHO - 3);
  force_tap(20, -777);
  expect_tap(20, -777, "force against forward slip shift");
  slip(1'b0);
  tick(LAT_AFE_NOMINAL + LAT_FE_ECHO - 3);
  force_tap(TAPS - 1, 999);
  expect_tap(TAPS - 1, 999, "force against backward slip shift");

  // Restart in the realignment cycle of each direction
  tick(130);
  slip(1'b1);
  tick(LAT_AFE_NOMINAL + LAT_FE_ECHO - 3);
  restart_pulse();
  tick(130);
  slip(1'b0);
  tick(LAT_AFE_NOMINAL + LAT_FE_ECHO - 3);
  restart_pulse();
  tick(130);

  // Force of g in the shift cycle of a backward slip: tap 79 takes g from before the force
  force_tap(EC_TAIL_INDEX, 5555);
  slip(1'b0);
  tick(LAT_AFE_NOMINAL + LAT_FE_ECHO - 3);
  force_tap(EC_TAIL_INDEX, -4321);
  expect_tap(TAPS - 1, 5555, "force of g against backward slip shift");
  read_tail(value);
  if (value != -4321) fail($sformatf("g reads %0d after its force, expected -4321", value));
  force_tap(EC_TAIL_INDEX, CoefMax + 5);
  read_tail(value);
  if (value != CoefMax) fail($sformatf("g reads %0d after a force above the range", value));
  force_tap(EC_TAIL_INDEX, longint'(32'sh8000_0000));
  read_tail(value);
  if (value != CoefMin) fail($sformatf("g reads %0d after a force below the range", value));

  // An index beyond the last tap is ignored
  force_tap(TAPS + 3, 1234);
  tick(5);
  $display(
      "ec_force: 48 forces against update, leak, restart and slip shift, 4 of them to g; restart in both realignment cycles");
  set_leak(0, 256);

  // Saturation: full-scale random error at shift 0 drives every tap into both limits
  sat_count = 0;
  residual_source = RES_RANDOM;
  random_residual = 8191;
  set_mode(MODE_TRAIN, 0);
  tick(2000);
  set_mode(MODE_HOLD, 0);
  tick(4);
  $display("ec_force: %0d saturation events at shift 0 with full-scale error, none wrapped",
           sat_count);
  if (sat_count == 0) fail("no saturation at full-scale error");
  test_overflow_events();
endtask

// One full-scale update that overflows tap k alone, with an action in its update cycle:
// 0 none, 1 force of tap k, 2 restart, 3 forward slip, 4 backward slip, 5 force of word 100
task automatic overflow_case(input int k, input int action, input logic expected);
  set_mode(MODE_HOLD, 0);
  restart_pulse();
  force_tap(k, 100000);
  tick(TAPS + 4);
  if (loop_bus.sat_event !== 1'b0) fail("sat_event before the overflow");
  set_mode(MODE_TRAIN, 0);
  fixed_residual = 8191;
  if (action == 3 || action == 4) slip(action == 3);
  else tick(1);
  fixed_residual = 0;
  tick(1);
  case (action)
    1: force_tap(k, 0);
    2: restart_pulse();
    5: force_tap(100, 32'h0080_0000);
    default: tick(1);
  endcase
  set_mode(MODE_HOLD, 0);
  if (loop_bus.sat_event !== expected) begin
    fail($sformatf(
         "overflow of tap %0d with action %0d: sat_event %0b, expected %0b",
         k,
         action,
         loop_bus.sat_event,
         expected
         ));
  end
  tick(50);
endtask

task automatic test_overflow_events();
  residual_source = RES_FIXED;
  tx_constant = 1;
  tick(2 * TAPS);
  overflow_case(30, 0, 1'b1);
  overflow_case(30, 1, 1'b0);
  overflow_case(30, 2, 1'b0);
  overflow_case(TAPS - 1, 3, 1'b0);
  overflow_case(5, 3, 1'b1);
  overflow_case(0, 4, 1'b0);
  overflow_case(5, 4, 1'b1);
  overflow_case(30, 5, 1'b1);

  // A clamped force raises the event, a force beyond the taps does not
  restart_pulse();
  tick(TAPS + 4);
  force_tap(5, 32'h0080_0000);
  if (loop_bus.sat_event !== 1'b1) fail("clamped force of tap 5 raised no sat_event");
  tick(2);
  force_tap(100, 32'h0080_0000);
  if (loop_bus.sat_event !== 1'b0) fail("force of word 100 raised sat_event");
  force_tap(EC_TAIL_INDEX, 32'hFF00_0000);
  if (loop_bus.sat_event !== 1'b1) fail("clamped force of g raised no sat_event");
  tx_constant = 0;
  restart_pulse();
  $display(
      "ec_force: one overflowing tap against force, restart and both slips, and clamped forces: sat_event as expected in 11 cases");
endtask

// A snapshot in the cycle of a force holds the value before the force
task automatic test_snapshot();
  longint values[TAPS];
  longint held;
  int index;

  tx_on = 1'b1;
  residual_source = RES_ECHO;
  set_mode(MODE_TRAIN, 9);
  tick(1500);
  for (int i = 0; i < 10; i++) begin
    index = int'($urandom_range(TAPS - 1));
    loop_bus.snap_req = 1'b1;
    loop_bus.force_valid = 1'b1;
    loop_bus.force_index = COEF_IDX_W'(index);
    loop_bus.force_data = WORD_W'(3000000 + i);
    tick(1);
    // model_coef now shows the forced value; the shadow must not
    held = longint'(model_coef[index]);
    loop_bus.snap_req = 1'b0;
    loop_bus.force_valid = 1'b0;
    loop_bus.read_index = COEF_IDX_W'(index);
    tick(1);
    if (longint'($signed(loop_bus.read_data)) == held) begin
      fail($sformatf("snapshot of tap %0d holds the forced value", index));
    end
    if (held != 3000000 + i) fail("force in the snapshot cycle was lost");
    tick(20);
  end

  // Snapshot during adaptation: every word as the model saw it
  for (int i = 0; i < 5; i++) begin
    read_taps(values);
    tick(37);
  end

  // g: the snapshot in the cycle of its force holds the value before it
  force_tap(EC_TAIL_INDEX, 2222);
  tick(3);
  loop_bus.snap_req = 1'b1;
  loop_bus.force_valid = 1'b1;
  loop_bus.force_index = COEF_IDX_W'(EC_TAIL_INDEX);
  loop_bus.force_data = WORD_W'(3333);
  tick(1);
  loop_bus.snap_req = 1'b0;
  loop_bus.force_valid = 1'b0;
  loop_bus.read_index = COEF_IDX_W'(EC_TAIL_INDEX);
  tick(1);
  if (longint'($signed(loop_bus.read_data)) != 2222) fail("snapshot of g holds the forced value");
  read_tail(held);
  if (held != 3333) fail("force of g in the snapshot cycle was lost");

  // Reads beyond the last tap return zero, up to the word below g
  loop_bus.read_index = COEF_IDX_W'(TAPS + 10);
  tick(2);
  if (loop_bus.read_data != '0) fail("read beyond the last tap");
  loop_bus.read_index = COEF_IDX_W'(EC_TAIL_INDEX - 1);
  tick(2);
  if (loop_bus.read_data != '0) fail("read of the word below g");
  $display(
      "ec_snapshot: 11 snapshots in the cycle of a force (one of g), 5 during adaptation, reads beyond the taps");
endtask

// Reset in mid-traffic with an access in the first cycle after it, and a cold-start restart
task automatic test_reset();
  longint values[TAPS];
  longint gain;

  tx_on = 1'b1;
  illegal_per_mille = 10;
  residual_source = RES_ECHO;
  set_tail(dfy_tb_pkg::ec_tail_word(150.0e3));
  set_mode(MODE_TRAIN, 8);
  force_tap(EC_TAIL_INDEX, 7000);
  tick(2000);
  read_taps(values);
  tick(100);

  // Reset while traffic and adaptation go on
  rst_n = 1'b0;
  tick(3);
  rst_n = 1'b1;
  set_mode(MODE_HOLD, 8);
  loop_bus.force_valid = 1'b1;
  loop_bus.force_index = 7;
  loop_bus.force_data = 12345;
  loop_bus.snap_req = 1'b1;
  loop_bus.read_index = 7;
  tick(1);
  loop_bus.force_valid = 1'b0;
  loop_bus.snap_req = 1'b0;
  tick(2);
  if (loop_bus.read_data != '0) fail("snapshot in the first cycle after reset");
  read_taps(values);
  for (int k = 0; k < TAPS; k++) begin
    if (values[k] != ((k == 7) ? 12345 : 0)) fail($sformatf("tap %0d after reset", k));
  end
  read_tail(gain);
  if (gain != 0) fail($sformatf("g reads %0d after reset", gain));

  // Restart clears the taps; the estimate drains within the filter length
  set_mode(MODE_TRAIN, 8);
  force_tap(EC_TAIL_INDEX, 7000);
  tick(2000);
  restart_pulse();
  set_mode(MODE_HOLD, 8);
  tick(TAPS + LAT_FE_ECHO);
  for (int i = 0; i < 50; i++) begin
    tick(1);
    if (echo_bus.estimate != '0) fail("estimate after restart");
  end
  read_taps(values);
  for (int k = 0; k < TAPS; k++) if (values[k] != 0) fail("tap after restart");
  read_tail(gain);
  if (gain != 0) fail($sformatf("g reads %0d after restart", gain));
  $display(
      "ec_reset: reset in traffic, first-cycle force and snapshot, restart; taps and g cleared");
endtask

// Opposite slips a few clocks apart on static taps, against the direct form
task automatic overlap_run(input logic [31:0] tail_word, input string label);
  int gaps[3] = '{2, 5, 40};
  longint checked_before;
  longint held_before;
  int slips;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  set_tail(tail_word);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = 1'b1;
  tx_on = 1'b1;
  illegal_per_mille = 20;
  tick(2);
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(1 << 18)) - (1 << 17);
    force_tap(k, direct_w[k]);
  end
  direct_g = longint'($urandom_range(1 << 14)) - (1 << 13);
  force_tap(EC_TAIL_INDEX, direct_g);
  tick(TAPS + 4);
  checked_before = direct_checked;
  held_before = direct_held;
  direct_from = now;
  direct_check = 1'b1;

  slips = 0;
  for (int i = 0; i < 3; i++) begin
    slip(1'b1);
    tick(gaps[i] - 1);
    slip(1'b0);
    tick(150);
    slip(1'b0);
    tick(gaps[i] - 1);
    slip(1'b1);
    tick(150);
    slips += 4;
  end
  tick(TAPS + 8);
  direct_check = 1'b0;
  $display("ec_slip_overlap: %s: %0d master slips, %0d estimates equal to the direct form", label,
           slips, direct_checked - checked_before);
  expect_direct_covered(checked_before, held_before);
endtask

task automatic test_slip_overlap();
  overlap_run(32'h0, "tail off");
  overlap_run(dfy_tb_pkg::ec_tail_word(150.0e3), "tail at 150 kHz");
  overlap_run(dfy_tb_pkg::ec_tail_word(4.0e3), "tail at 4 kHz");
endtask

// Master code walks near the wrap, one code step per clock at most as the interface allows: short
// walks across the wrap and back give alternating slips 1 to 12 cycles apart, longer ones single
// slips. Static forced taps and g, loops on HOLD, every estimate against the direct form. With
// forces, a tap near the end or g is forced again in some pauses of the walk, and the samples
// whose sums were in flight at the force are left to the checker.
task automatic walk_run(input logic [31:0] tail_word, input longint gain_range, input int bulk,
                        input int walks, input logic full_scale_end, input logic with_forces,
                        input string label);
  int code;
  int target;
  int dwell;
  int forward_slips;
  int backward_slips;
  int gaps_covered;
  int gap_seen[13];
  longint last_slip;
  longint checked_before;
  longint held_before;
  int forces;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_W'(bulk);
  set_tail(tail_word);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = 1'b1;
  tx_on = 1'b1;
  illegal_per_mille = 0;
  tick(2);
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(6000)) - 3000;
    // The last two taps and g at full scale hold the largest partial sums a slip can leave
    if (full_scale_end && k >= TAPS - 2) direct_w[k] = CoefMax;
    force_tap(k, direct_w[k]);
  end
  direct_g = full_scale_end ? CoefMax : longint'($urandom_range(2 * gain_range)) - gain_range;
  force_tap(EC_TAIL_INDEX, direct_g);
  tick(TAPS + 4);
  checked_before = direct_checked;
  held_before = direct_held;
  direct_from = now;
  direct_check = 1'b1;

  forces = 0;
  code = int'($urandom_range(127));
  forward_slips = 0;
  backward_slips = 0;
  gaps_covered = 0;
  last_slip = -1000;
  for (int j = 0; j < 13; j++) gap_seen[j] = 0;
  for (int i = 0; i < walks; i++) begin
    // Mostly a code within two steps of the wrap, sometimes one far from it
    if ($urandom_range(9) == 0) target = 32 + int'($urandom_range(63));
    else target = (int'($urandom_range(4)) + 126) % 128;
    dwell = int'($urandom_range(10));
    while (code != target) begin
      int up;
      int next;
      up = (target - code + 128) % 128;
      next = (up <= 64) ? (code + 1) % 128 : (code + 127) % 128;
      timing_bus.slip_fwd = code == 127 && next == 0;
      timing_bus.slip_bwd = code == 0 && next == 127;
      if (timing_bus.slip_fwd || timing_bus.slip_bwd) begin
        if (now - last_slip <= 12) gap_seen[now-last_slip]++;
        if (timing_bus.slip_fwd) forward_slips++;
        else backward_slips++;
        last_slip = now;
      end
      code = next;
      tick(1);
    end
    timing_bus.slip_fwd = 1'b0;
    timing_bus.slip_bwd = 1'b0;
    tick(dwell);
    if (with_forces && $urandom_range(7) == 0) begin
      int index;
      // Every shift so far has reached the direct form's taps before the force
      tick(LAT_FE_ECHO + 3);
      index = (TAPS - 4) + int'($urandom_range(4));
      direct_hold_until = now + TAPS + 4;
      if (index == TAPS) begin
        direct_g = longint'($urandom_range(2 * gain_range)) - gain_range;
        force_tap(EC_TAIL_INDEX, direct_g);
      end else begin
        direct_w[index] = longint'($urandom_range(6000)) - 3000;
        force_tap(index, direct_w[index]);
      end
      forces++;
    end
  end
  tick(TAPS + 8);
  direct_check = 1'b0;
  for (int j = 1; j < 13; j++) if (gap_seen[j] > 0) gaps_covered++;
  $display(
      "ec_slip_walk: %s, bulk %0d, g %0d: %0d forward and %0d backward slips, %0d of the gaps 1 to 12 seen, %0d forces, %0d estimates equal to the direct form, %0d after forces left to the checker",
      label, bulk, direct_g, forward_slips, backward_slips, gaps_covered, forces,
      direct_checked - checked_before, direct_held - held_before);
  expect_direct_covered(checked_before, held_before);
  if (gaps_covered < 12) fail("the walks did not give every gap from 1 to 12 cycles");
endtask

task automatic test_slip_walk();
  walk_run(32'h0, 2000000, int'(EC_BULK_DEF), 1500, 1'b0, 1'b0, "tail off");
  walk_run(32'h0, 2000000, 0, 1500, 1'b0, 1'b0, "tail off");
  walk_run(dfy_tb_pkg::ec_tail_word(150.0e3), 100000, (1 << EC_BULK_W) - 1, 1500, 1'b0, 1'b0,
           "tail at 150 kHz");
  walk_run(32'h0, 0, int'(EC_BULK_DEF), 600, 1'b1, 1'b0, "taps 78, 79 and g at full scale");
  walk_run(32'h0, 2000000, int'(EC_BULK_DEF), 1500, 1'b0, 1'b1, "tail off, forces in the walk");
endtask

// Tail gain on a high-pass coupling tail past the taps, at both corners
task automatic tail_run(input real corner_hz, output string problem);
  localparam real tail_db = -30.0;
  localparam int Window = 65536;
  gear_table_t gears;
  logic [31:0] word;
  real erle_off;
  real erle_on;
  real expected_gain;
  real pole;
  real relative;
  real gain_sum;
  real gain_square;
  real gain_mean;
  real gain_rms;
  longint gain;
  longint peak;
  longint state_peak;

  gears = gear_defaults(SCHED_EC_TRAIN);
  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  load_hp_echo(corner_hz, tail_db);
  word = dfy_tb_pkg::ec_tail_word(corner_hz);
  tx_on = 1'b1;
  illegal_per_mille = 0;
  noise_rms = 0.5;
  residual_source = RES_ECHO;
  sat_count = 0;

  // Taps alone, tail section off
  set_tail(32'h0);
  tick(6 * int'(1.0 / (1.0 - tail_pole)));
  for (int g = 0; g < GEAR_COUNT; g++) begin
    set_mode(MODE_TRAIN, int'(gears[g].shift));
    tick((gears[g].dwell != 0) ? int'(gears[g].dwell) << DWELL_UNIT_LOG2 : 8192);
  end
  start_measure();
  tick(8192);
  measure  = 1'b0;
  erle_off = erle_db();

  // Same gears from zero with the tail section on
  set_mode(MODE_HOLD, 0);
  restart_pulse();
  set_tail(word);
  tick(6 * int'(1.0 / (1.0 - tail_pole)));
  peak = 0;
  for (int g = 0; g < GEAR_COUNT; g++) begin
    int dwell;
    dwell = (gears[g].dwell != 0) ? int'(gears[g].dwell) << DWELL_UNIT_LOG2 : 8192;
    set_mode(MODE_TRAIN, int'(gears[g].shift));
    for (int c = 0; c < dwell; c++) begin
      tick(1);
      if (model_tail_gain > peak) peak = model_tail_gain;
      if (-model_tail_gain > peak) peak = -model_tail_gain;
    end
  end
  // g wanders with the short-term fit while u is small, so it is judged by its mean. The window
  // spans about 25 time constants of u at 4 kHz, so u takes its large values as well.
  start_measure();
  gain_sum = 0.0;
  gain_square = 0.0;
  state_peak = 0;
  for (int c = 0; c < Window; c++) begin
    tick(1);
    gain_sum += real'(model_tail_gain);
    gain_square += real'(model_tail_gain) ** 2;
    if (model_tail_gain > peak) peak = model_tail_gain;
    if (-model_tail_gain > peak) peak = -model_tail_gain;
    if (model_tail_state > state_peak) state_peak = model_tail_state;
    if (-model_tail_state > state_peak) state_peak = -model_tail_state;
  end
  measure   = 1'b0;
  erle_on   = erle_db();
  gain_mean = gain_sum / real'(Window);
  gain_rms  = $sqrt(gain_square / real'(Window) - gain_mean * gain_mean);
  read_tail(gain);

  // Best gain for the register's pole against the applied one
  pole = tail_pole_of(word);
  expected_gain = tail_amp * 1024.0 * (1.0 - pole * pole) / (1.0 - pole * tail_pole);
  relative = (gain_mean - expected_gain) / expected_gain;
  $display(
      "ec_tail: corner %0.0f kHz, EC_TAIL 0x%05h, tail %0.1f dB past the taps: ERLE %0.1f dB with the taps alone, %0.1f dB with the tail section (target 40 dB)",
      corner_hz / 1.0e3, word, tail_db, erle_off, erle_on);
  $display(
      "ec_tail: corner %0.0f kHz: g mean %0.0f, rms %0.0f, best %0.0f (%0.1f %%), last read %0d, peak |g| %0d of %0d, %0d saturation events, largest |u| %0.1f symbols",
      corner_hz / 1.0e3, gain_mean, gain_rms, expected_gain, 100.0 * relative, gain, peak, CoefMax,
      sat_count, real'(state_peak) / real'(1 << EC_TAIL_U_FRAC));
  problem = "";
  if (sat_count != 0 || peak >= CoefMax) begin
    problem = $sformatf("%0d saturation events at %0.0f kHz, peak |g| %0d", sat_count,
                        corner_hz / 1.0e3, peak);
  end
  if (relative > 0.1 || relative < -0.1) begin
    problem = $sformatf(
        "mean g %0.0f at %0.0f kHz, expected %0.0f within 10 %%",
        gain_mean,
        corner_hz / 1.0e3,
        expected_gain
    );
  end
  if (erle_on < 40.0) begin
    problem = $sformatf("ERLE %0.1f dB below 40 dB at %0.0f kHz", erle_on, corner_hz / 1.0e3);
  end
  set_mode(MODE_HOLD, 0);
  clear_hp_echo();
endtask

// Both corners run before the verdict
task automatic test_tail();
  string low;
  string high;
  tail_run(4.0e3, low);
  tail_run(400.0e3, high);
  if (low != "") fail(low);
  if (high != "") fail(high);
endtask

// A silent window empties a large tail state exactly, and the taps' direct form comes back
task automatic decay_run(input logic [31:0] word, input int level, input string label);
  longint peak;
  longint zero_at;
  longint off_at;
  longint bare_checked;
  int window;
  int build;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  set_tail(word);
  set_mode(MODE_HOLD, 0);
  tx_on = 1'b0;
  tick(2);
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(1 << 15)) - (1 << 14);
    force_tap(k, direct_w[k]);
  end
  direct_g = 1500;
  force_tap(EC_TAIL_INDEX, direct_g);
  tick(TAPS + 4);
  direct_from = now;
  direct_check = 1'b1;

  // Constant symbols drive u toward its largest value
  build = 3 * int'(1.0 / (1.0 - tail_pole_of(word))) + 200;
  tx_constant = level;
  tx_on = 1'b1;
  peak = 0;
  for (int c = 0; c < build; c++) begin
    tick(1);
    if (model_tail_state > peak) peak = model_tail_state;
    if (-model_tail_state > peak) peak = -model_tail_state;
  end
  tx_on = 1'b0;
  tx_constant = 0;
  off_at = now;

  // Silent window; near the end a large g makes any leftover in u visible in the estimate
  window = 0;
  zero_at = -1;
  while (window < 200000 && (direct_u > (longint'(1) <<< (EC_TAIL_U_FRAC + 1)) ||
                              -direct_u > (longint'(1) <<< (EC_TAIL_U_FRAC + 1)))) begin
    tick(1);
    window++;
  end
  direct_check = 1'b0;
  direct_g = longint'(1) <<< 21;
  force_tap(EC_TAIL_INDEX, direct_g);
  tick(8);
  direct_from  = now;
  direct_check = 1'b1;
  while (window < 200000 && zero_at < 0) begin
    tick(1);
    window++;
    if (direct_u == 0 && model_tail_state == 0) zero_at = now;
  end
  tick(4 * TAPS);
  window += 4 * TAPS;
  if (zero_at < 0)
    fail($sformatf("%s: u still %0d after %0d silent cycles", label, direct_u, window));
  if (model_tail_state != 0 || direct_u != 0) fail($sformatf("%s: u left zero", label));

  // Transmitter back on: until its symbols reach the tail input u stays 0
  bare_checked = 0;
  tx_on = 1'b1;
  while (direct_u == 0 && bare_checked < 2 * TAPS) begin
    tick(1);
    bare_checked++;
  end
  if (bare_checked < int'(cfg_bus.ec.bulk_delay) + TAPS - 4) begin
    fail($sformatf("%s: u left zero %0d cycles after the transmitter resumed", label, bare_checked
         ));
  end
  direct_check = 1'b0;
  $display(
      "ec_tail_decay: %s, EC_TAIL 0x%05h: peak |u| %0.1f symbols, exactly 0 %0d cycles after the transmitter stopped, %0d estimates equal to the taps' direct form after it",
      label, word, real'(peak) / real'(1 << EC_TAIL_U_FRAC), zero_at - off_at, bare_checked);
endtask

task automatic test_tail_decay();
  decay_run(dfy_tb_pkg::ec_tail_word(4.0e3), 1, "4 kHz, positive run");
  decay_run(dfy_tb_pkg::ec_tail_word(400.0e3), -1, "400 kHz, negative run");
endtask

// A far end that starts inside echo training: a burst of large residuals must not throw g off,
// and a lasting rise of the residual must still reach g
task automatic test_tail_outlier();
  localparam real corner_hz = 60.0e3;
  localparam int Burst = 32;
  localparam int Span = Burst + 16;
  localparam int Bursts = 8;
  gear_table_t gears;
  logic [31:0] word;
  real pole;
  real expected_gain;
  real quiet_move;
  real burst_move;
  real gain_sum;
  real gain_mean;
  real relative;
  longint gain_before;
  longint history[Span];
  real bound_after;

  gears = gear_defaults(SCHED_EC_TRAIN);
  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  load_hp_echo(corner_hz, -30.0);
  word = dfy_tb_pkg::ec_tail_word(corner_hz);
  set_tail(word);
  tx_on = 1'b1;
  illegal_per_mille = 0;
  noise_rms = 0.5;
  far_amp = 0.0;
  residual_source = RES_ECHO;
  sat_count = 0;
  tick(6 * int'(1.0 / (1.0 - tail_pole)));
  for (int g = 0; g < GEAR_COUNT; g++) begin
    set_mode(MODE_TRAIN, int'(gears[g].shift));
    tick((gears[g].dwell != 0) ? int'(gears[g].dwell) << DWELL_UNIT_LOG2 : 16384);
  end
  pole = tail_pole_of(word);
  expected_gain = tail_amp * 1024.0 * (1.0 - pole * pole) / (1.0 - pole * tail_pole);

  // Largest move of g over the burst's span in quiet training, for scale
  quiet_move = 0.0;
  for (int c = 0; c < 8192; c++) begin
    tick(1);
    if (c >= Span) begin
      real move;
      move = real'(model_tail_gain - history[c%Span]);
      if (move < 0.0) move = -move;
      if (move > quiet_move) quiet_move = move;
    end
    history[c%Span] = model_tail_gain;
  end

  // Far end at 600 SAMPLE for Burst cycles, each time while |u| is below 3 symbols where the
  // normalized step is largest, then the g step pipeline drains
  burst_move = 0.0;
  for (int b = 0; b < Bursts; b++) begin
    real move;
    tick(4096);
    while (model_tail_state >= 3 * (1 << EC_TAIL_U_FRAC) ||
           -model_tail_state >= 3 * (1 << EC_TAIL_U_FRAC)) begin
      tick(1);
    end
    gain_before = model_tail_gain;
    far_amp = 600.0;
    tick(Burst);
    far_amp = 0.0;
    tick(Span - Burst);
    move = real'(model_tail_gain - gain_before);
    if (move < 0.0) move = -move;
    if (move > burst_move) burst_move = move;
  end
  $display(
      "ec_tail_outlier: corner %0.0f kHz, best g %0.0f: g moved at most %0.0f over %0d far-end bursts of 600 SAMPLE for %0d cycles, at most %0.0f in quiet training over the same span",
      corner_hz / 1.0e3, expected_gain, burst_move, Bursts, Burst, quiet_move);
  if (burst_move > 0.02 * (expected_gain < 0.0 ? -expected_gain : expected_gain) + quiet_move) begin
    fail($sformatf("g moved %0.0f over a burst, more than 2 %% of %0.0f above the quiet %0.0f",
                   burst_move, expected_gain, quiet_move));
  end

  // Lasting rise of the residual from 0.5 to 24 SAMPLE rms with g forced to 0: the bound must
  // follow the errors, and g must return to its fit
  noise_rms = 24.0;
  force_tap(EC_TAIL_INDEX, 0);
  tick(2048);
  bound_after = real'(u_model.gain_level) / real'(1 << (EC_TAIL_LEVEL_SHIFT - EC_TAIL_CLIP_SHIFT));
  tick(30720);
  gain_sum = 0.0;
  for (int c = 0; c < 16384; c++) begin
    tick(1);
    gain_sum += real'(model_tail_gain);
  end
  gain_mean = gain_sum / 16384.0;
  relative  = (gain_mean - expected_gain) / expected_gain;
  $display(
      "ec_tail_outlier: residual noise raised to 24 SAMPLE rms, g forced to 0: error bound %0.1f SAMPLE after 2048 cycles, mean g %0.0f after 32768 cycles (%0.1f %% from the best)",
      bound_after, gain_mean, 100.0 * relative);
  if (bound_after < 2.0 * 24.0) begin
    fail($sformatf("error bound %0.1f SAMPLE below twice the noise rms after the rise",
                   bound_after));
  end
  if (relative > 0.1 || relative < -0.1) begin
    fail($sformatf("mean g %0.0f after the rise, expected %0.0f within 10 %%", gain_mean,
                   expected_gain));
  end
  if (sat_count != 0) fail("saturation in the outlier test");
  noise_rms = 0.0;
  set_mode(MODE_HOLD, 0);
  clear_hp_echo();
endtask

// Tracking across slips: one coefficient read back per cycle, and every error paired with its
// own sample
task automatic track_slip_run(input int main_pos);
  real erle;
  longint paired_before;

  set_mode(MODE_HOLD, 0);
  cfg_bus.ffe.main_pos = FFE_POS_W'(main_pos);
  tick(2 * TAPS);
  set_mode(MODE_TRACK_FD, 12);
  tick(2000);
  paired_before = paired_count;
  sweep_reads   = 1'b1;
  for (int i = 0; i < 6; i++) begin
    int gap;
    gap = (i % 3 == 0) ? 2 : (i % 3 == 1) ? 5 : 40;
    slip(1'b1);
    tick(gap - 1);
    slip(1'b0);
    tick(300);
    slip(1'b0);
    tick(gap - 1);
    slip(1'b1);
    tick(300);
  end
  start_measure();
  tick(2000);
  measure = 1'b0;
  sweep_reads = 1'b0;
  tick(2);
  loop_bus.snap_req = 1'b0;
  erle = erle_db();
  $display(
      "ec_track_slip: main tap %0d, 24 slips while tracking: %0d errors paired with their samples, ERLE %0.1f dB, %0d saturations",
      main_pos, paired_count - paired_before, erle, sat_count);
  if (paired_count == paired_before) fail("no tracking update was paired");
endtask

task automatic test_track_slip();
  tx_on = 1'b1;
  residual_source = RES_ECHO;
  noise_rms = 0.25;
  err_gain = 4.0;
  err_noise_rms = 2.0;
  timing_bus.role_master = 1'b1;
  load_hp_echo(150.0e3, -30.0);
  set_tail(dfy_tb_pkg::ec_tail_word(150.0e3));
  set_leak(12, 4);
  set_mode(MODE_TRAIN, 7);
  tick(3000);
  set_mode(MODE_TRAIN, 10);
  tick(6000);
  sat_count = 0;
  echo_follows_slips = 1'b1;
  pair_check = 1'b1;
  track_slip_run(int'(FFE_MAIN_POS_DEF));
  track_slip_run(15);
  pair_check = 1'b0;
  echo_follows_slips = 1'b0;
  set_leak(0, 256);
  clear_hp_echo();
endtask

// Leakage in full-duplex tracking. The taps and g are trained with the tail section, then track a
// zero-mean slicer error with leakage on: first at the full-duplex setting, then at leak shift 4.
// Every coefficient must stay within the drift bound, and g within 5 % of its trained value.
task automatic leak_track_run(input real corner_hz, output string problem);
  localparam int TrainWindow = 16384;
  localparam int Settle = 40000;
  localparam int Window = 120000;
  localparam int Interval = 256;
  localparam real GainLimit = 0.05;
  int shifts[2] = '{8, 4};
  gear_table_t gears;
  logic [31:0] word;
  real gain_trained;
  real gain_sum;
  real gain_mean;
  real relative;
  real erle;
  longint visit_cycles;
  longint cap[TAPS];
  longint gain_cap;
  longint step_peak;
  longint gain_step_peak;
  longint bound;
  longint gain_bound;
  longint tap_peak;
  longint gain_peak;

  gears = gear_defaults(SCHED_EC_TRAIN);
  problem = "";
  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  cfg_bus.ffe.main_pos = FFE_MAIN_POS_DEF;
  load_hp_echo(corner_hz, -30.0);
  word = dfy_tb_pkg::ec_tail_word(corner_hz);
  set_tail(word);
  set_leak(0, Interval);
  tx_on = 1'b1;
  illegal_per_mille = 0;
  noise_rms = 0.5;
  residual_source = RES_ECHO;
  bubble_per_mille = 0;
  sat_count = 0;

  // Training through the default gears, g taken as its mean over the end of the last one
  tick(6 * int'(1.0 / (1.0 - tail_pole)));
  for (int g = 0; g < GEAR_COUNT; g++) begin
    set_mode(MODE_TRAIN, int'(gears[g].shift));
    tick((gears[g].dwell != 0) ? int'(gears[g].dwell) << DWELL_UNIT_LOG2 : 8192);
  end
  gain_sum = 0.0;
  for (int c = 0; c < TrainWindow; c++) begin
    tick(1);
    gain_sum += real'(model_tail_gain);
  end
  gain_trained = gain_sum / real'(TrainWindow);

  // Tracking: the slicer error is the residual at the master's gain plus slicer noise
  err_gain = 0.61;
  err_noise_rms = 8.0;
  visit_cycles = longint'(TAPS + 1) * Interval;
  foreach (shifts[i]) begin
    set_mode(MODE_TRACK_FD, 11);
    set_leak(shifts[i], Interval);

    // The first rotation sets each coefficient's own cap: the bound holds from its first visit on
    // against the larger of B and its magnitude there
    step_peak = 0;
    gain_step_peak = 0;
    gain_cap = 0;
    for (int k = 0; k < TAPS; k++) cap[k] = 0;
    tap_peak = 0;
    gain_peak = 0;
    gain_sum = 0.0;
    for (int c = 0; c < Settle + Window; c++) begin
      longint magnitude;
      if (c == Settle) start_measure();
      tick(1);
      magnitude = (u_model.step < 0) ? -u_model.step : u_model.step;
      if (magnitude > step_peak) step_peak = magnitude;
      magnitude = (u_model.gain_step < 0) ? -u_model.gain_step : u_model.gain_step;
      if (magnitude > gain_step_peak) gain_step_peak = magnitude;
      bound = (longint'(1) <<< shifts[i]) * (visit_cycles * step_peak + 1);
      gain_bound = (longint'(1) <<< (shifts[i] + EC_TAIL_GAIN_EXTRA)) *
          (visit_cycles * gain_step_peak + 1);
      for (int k = 0; k < TAPS; k++) begin
        magnitude = (model_coef[k] < 0) ? -longint'(model_coef[k]) : longint'(model_coef[k]);
        if (c <= visit_cycles + 2) begin
          if (magnitude > cap[k]) cap[k] = magnitude;
        end else if (magnitude > bound && magnitude > cap[k]) begin
          problem = $sformatf("%0.0f kHz, leak shift %0d: tap %0d at %0d beyond the bound %0d",
                              corner_hz / 1.0e3, shifts[i], k, model_coef[k], bound);
        end
        if (magnitude > tap_peak) tap_peak = magnitude;
      end
      magnitude = (u_model.gain_acc < 0) ? -u_model.gain_acc : u_model.gain_acc;
      if (c <= visit_cycles + 2) begin
        if (magnitude > gain_cap) gain_cap = magnitude;
      end else if (magnitude > gain_bound && magnitude > gain_cap) begin
        problem = $sformatf("%0.0f kHz, leak shift %0d: G at %0d beyond the bound %0d",
                            corner_hz / 1.0e3, shifts[i], u_model.gain_acc, gain_bound);
      end
      if (magnitude > gain_peak) gain_peak = magnitude;
      if (c >= Settle) gain_sum += real'(model_tail_gain);
    end
    measure = 1'b0;
    erle = erle_db();
    gain_mean = gain_sum / real'(Window);
    relative = (gain_mean - gain_trained) / gain_trained;
    $display(
        "ec_leak_track: %0.0f kHz, EC_LEAK 0x%08h: g trained %0.0f, tracking mean %0.0f (%0.2f %%); ERLE %0.1f dB; D %0d, B %0d, peak tap %0d; D_g %0d, B_G %0d, peak |G| %0d",
        corner_hz / 1.0e3, (Interval << LEAK_INTERVAL_LSB) | shifts[i], gain_trained, gain_mean,
        100.0 * relative, erle, step_peak, bound, tap_peak, gain_step_peak, gain_bound, gain_peak);
    if (relative > GainLimit || relative < -GainLimit) begin
      problem = $sformatf("%0.0f kHz, leak shift %0d: mean g %0.0f against %0.0f trained",
                          corner_hz / 1.0e3, shifts[i], gain_mean, gain_trained);
    end
    if (shifts[i] == 8 && erle < 40.0) begin
      problem = $sformatf("%0.0f kHz, full-duplex setting: ERLE %0.1f dB below 40 dB",
                          corner_hz / 1.0e3, erle);
    end
  end
  if (sat_count != 0) problem = $sformatf("%0d saturation events", sat_count);
  err_gain = 1.0;
  err_noise_rms = 0.0;
  set_leak(0, Interval);
  set_mode(MODE_HOLD, 0);
  clear_hp_echo();
endtask

task automatic test_leak_track();
  string low;
  string high;
  leak_track_run(4.0e3, low);
  leak_track_run(400.0e3, high);
  if (low != "") fail(low);
  if (high != "") fail(high);
endtask

// Random code walks on static taps. Every step is -1, 0 or +1 as the interface allows, in episodes
// that mostly keep the code near the wrap. The master's slips come from the walk as the timing
// unit reports them, every estimate is checked against the direct form with the shifted taps, and
// a snapshot at the end of each segment against the shifted taps themselves.

// Walk state and statistics
int walk_code;
logic walk_crossings;
longint walk_budget;
longint walk_cycles;
longint walk_near;
int walk_slips[2];
int walk_gap_bins[5];
int walk_pairs[2];
longint walk_pair_min;
longint walk_last_slip;
int walk_last_dir;

// Signed distance from the wrap: 0 to 63 above it, -1 to -64 below it
function automatic int wrap_offset(input int code);
  return (code < PI_STEPS / 2) ? code : code - int'(PI_STEPS);
endfunction

function automatic logic chance(input int per_mille);
  return int'($urandom_range(999)) < per_mille;
endfunction

task automatic walk_slip(input int dir);
  longint gap;
  walk_slips[dir]++;
  if (walk_last_slip >= 0) begin
    gap = now - walk_last_slip;
    if (gap == 1) walk_gap_bins[0]++;
    else if (gap == 2) walk_gap_bins[1]++;
    else if (gap <= 12) walk_gap_bins[2]++;
    else if (gap < PI_STEPS) walk_gap_bins[3]++;
    else walk_gap_bins[4]++;
    if (dir == walk_last_dir) begin
      walk_pairs[dir]++;
      if (gap < walk_pair_min) walk_pair_min = gap;
    end
  end
  walk_last_slip = now;
  walk_last_dir  = dir;
endtask

// One clock of the walk. The slip pulse is high in the cycle that first shows the wrapped code,
// and only with role_master (constant over a run). In the slave every crossing is driven anyway
// when walk_crossings is set, to show that the unit ignores it.
task automatic walk_step(input int delta);
  int   next;
  logic forward;
  logic backward;
  next = (walk_code + delta + int'(PI_STEPS)) % int'(PI_STEPS);
  forward = walk_code == int'(PI_STEPS) - 1 && next == 0;
  backward = walk_code == 0 && next == int'(PI_STEPS) - 1;
  timing_bus.slip_fwd = forward && (timing_bus.role_master || walk_crossings);
  timing_bus.slip_bwd = backward && (timing_bus.role_master || walk_crossings);
  if (forward) walk_slip(1);
  if (backward) walk_slip(0);
  walk_code = next;
  walk_budget--;
  walk_cycles++;
  if (wrap_offset(walk_code) >= -8 && wrap_offset(walk_code) < 8) walk_near++;
  tick(1);
endtask

// Straight to a distance from the wrap, holding on some clocks
task automatic walk_to(input int offset, input int hold_per_mille);
  while (walk_budget > 0 && wrap_offset(walk_code) != offset) begin
    if (chance(hold_per_mille)) walk_step(0);
    else walk_step((wrap_offset(walk_code) < offset) ? 1 : -1);
  end
endtask

// Random steps within a band around the wrap
task automatic walk_dither(input int cycles, input int band, input int hold_per_mille,
                           input int up_per_mille);
  walk_to(int'($urandom_range(2 * band - 1)) - band, 0);
  repeat (cycles) begin
    int x;
    int delta;
    if (walk_budget <= 0) break;
    x = wrap_offset(walk_code);
    delta = chance(up_per_mille) ? 1 : -1;
    if (x + delta >= band || x + delta < -band) delta = -delta;
    walk_step(chance(hold_per_mille) ? 0 : delta);
  end
endtask

// Back and forth across the wrap, a slip every clock or every second clock
task automatic walk_toggle(input int slips, input int pause_per_mille);
  walk_to($urandom_range(1) ? 0 : -1, 0);
  repeat (slips) begin
    if (walk_budget <= 0) break;
    walk_step((walk_code == 0) ? -1 : 1);
    if (chance(pause_per_mille) && walk_budget > 0) walk_step(0);
  end
endtask

// Whole turns in one direction: the walk goes on until it has crossed the wrap the given number
// of times, so the slips of that direction come 128 or more clocks apart
task automatic walk_turn(input int delta, input int crossings, input int hold_per_mille);
  int target;
  target = walk_slips[0] + walk_slips[1] + crossings;
  while (walk_budget > 0 && walk_slips[0] + walk_slips[1] < target) begin
    walk_step(chance(hold_per_mille) ? 0 : delta);
  end
  walk_drift(delta, int'($urandom_range(5)), 1000);
endtask

// One step in a fixed direction at a given rate, as a frequency offset would move the code
task automatic walk_drift(input int delta, input int cycles, input int step_per_mille);
  repeat (cycles) begin
    if (walk_budget <= 0) break;
    walk_step(chance(step_per_mille) ? delta : 0);
  end
endtask

task automatic walk_episodes(input longint cycles, input int first_turn);
  int pick;
  walk_budget = cycles;
  if (first_turn != 0) walk_turn(first_turn, 2, $urandom_range(1) ? 0 : int'($urandom_range(400)));
  while (walk_budget > 0) begin
    pick = int'($urandom_range(99));
    if (pick < 45) begin
      walk_dither(1 + int'($urandom_range(299)), 1 + int'($urandom_range(7)),
                  $urandom_range(3) * 300, 300 + int'($urandom_range(400)));
    end else if (pick < 62) begin
      walk_toggle(2 + int'($urandom_range(38)), $urandom_range(2) * 500);
    end else if (pick < 69) begin
      walk_turn($urandom_range(1) ? 1 : -1, 2 + int'($urandom_range(3) == 0),
                $urandom_range(1) ? 0 : int'($urandom_range(400)));
    end else if (pick < 79) begin
      // Out to a code far from the wrap and back: single slips tens to hundreds of clocks apart
      walk_to(($urandom_range(1) ? 1 : -1) * (9 + int'($urandom_range(54))),
              $urandom_range(1) * int'($urandom_range(500)));
      walk_to(int'($urandom_range(5)) - 3, $urandom_range(1) * int'($urandom_range(500)));
    end else if (pick < 89) begin
      walk_drift(0, 1 + int'($urandom_range(299)), 0);
    end else begin
      walk_drift($urandom_range(1) ? 1 : -1, 1 + int'($urandom_range(299)),
                 (int'($urandom_range(3)) == 0) ? 1000 : 20 + int'($urandom_range(280)));
    end
  end
  timing_bus.slip_fwd = 1'b0;
  timing_bus.slip_bwd = 1'b0;
endtask

// New random taps and g with the code still; the samples whose sums see a force are not checked
task automatic walk_load(input longint gain_range, input logic full_scale_end);
  longint tap_range;
  tap_range = $urandom_range(1) ? 3000 : (1 << 17);
  direct_hold_until = now + 2 * TAPS + 8;
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(2 * tap_range)) - tap_range;
    if (full_scale_end && k >= TAPS - 2) direct_w[k] = $urandom_range(1) ? CoefMax : CoefMin;
    force_tap(k, direct_w[k]);
  end
  if (full_scale_end) direct_g = $urandom_range(1) ? CoefMax : CoefMin;
  else direct_g = longint'($urandom_range(2 * gain_range)) - gain_range;
  force_tap(EC_TAIL_INDEX, direct_g);
endtask

// Snapshot against the direct form's taps, once the last shift has reached both
task automatic walk_compare();
  longint values[TAPS];
  longint gain;
  tick(LAT_FE_ECHO + 3);
  read_taps(values);
  expect_taps_equal(direct_w, values, "snapshot after the walk");
  read_tail(gain);
  if (gain != direct_g) fail($sformatf("g reads %0d after the walk, expected %0d", gain, direct_g));
endtask

task automatic random_walk_run(input logic master, input logic [31:0] tail_word,
                               input longint gain_range, input int bulk, input longint cycles,
                               input string label);
  longint checked_before;
  longint held_before;
  longint walked;
  int segments;
  int turn;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_W'(bulk);
  set_tail(tail_word);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = master;
  walk_crossings = !master;
  tx_on = 1'b1;
  illegal_per_mille = 0;
  tick(2);

  walk_code = int'($urandom_range(PI_STEPS - 1));
  walk_cycles = 0;
  walk_near = 0;
  walk_slips = '{0, 0};
  walk_pairs = '{0, 0};
  walk_gap_bins = '{0, 0, 0, 0, 0};
  walk_pair_min = 1 << 30;
  walk_last_slip = -1;
  walk_last_dir = 0;
  checked_before = direct_checked;
  held_before = direct_held;
  direct_from = now;
  direct_check = 1'b1;

  // Every second segment opens with a whole turn, the direction alternating from turn to turn
  walked = 0;
  segments = 0;
  turn = $urandom_range(1) ? 1 : -1;
  while (walked < cycles) begin
    longint length;
    length = 300 + longint'($urandom_range(1200));
    if (length > cycles - walked) length = cycles - walked;
    walk_load(gain_range, tail_word == 0 && $urandom_range(3) == 0);
    walk_episodes(length, (segments % 2 == 0) ? turn : 0);
    if (segments % 2 == 0) turn = -turn;
    walk_compare();
    walked += length;
    segments++;
  end
  tick(TAPS + 8);
  direct_check = 1'b0;

  $display("ec_slip_random: %s, %s, bulk %0d: %0d cycles in %0d segments, %0.0f %% within 8 codes of the wrap",
           master ? "master" : "slave", label, bulk, walk_cycles, segments,
           100.0 * real'(walk_near) / real'(walk_cycles));
  $display("ec_slip_random:   crossings %0d forward, %0d backward, gaps 1: %0d, 2: %0d, 3 to 12: %0d, 13 to 127: %0d, 128 and more: %0d",
           walk_slips[1], walk_slips[0], walk_gap_bins[0], walk_gap_bins[1], walk_gap_bins[2],
           walk_gap_bins[3], walk_gap_bins[4]);
  $display("ec_slip_random:   same direction in a row %0d forward, %0d backward, closest %0d cycles; %0d estimates equal to the direct form, %0d after loads not checked",
           walk_pairs[1], walk_pairs[0], (walk_pairs[0] + walk_pairs[1] > 0) ? walk_pair_min : 0,
           direct_checked - checked_before, direct_held - held_before);

  expect_direct_covered(checked_before, held_before);
  if (walk_pairs[0] + walk_pairs[1] > 0 && walk_pair_min < PI_STEPS) begin
    fail($sformatf("two crossings in one direction %0d cycles apart", walk_pair_min));
  end
  if (walk_gap_bins[0] == 0 || walk_gap_bins[1] == 0) fail("no crossings 1 and 2 cycles apart");
  if (walk_pairs[0] == 0 || walk_pairs[1] == 0) fail("no whole turn in one of the directions");
endtask

task automatic test_slip_random();
  longint cycles;
  if (!$value$plusargs("walk_cycles=%d", cycles)) cycles = 6000;
  random_walk_run(1'b1, 32'h0, 2000000, int'(EC_BULK_DEF), cycles, "tail off");
  random_walk_run(1'b1, dfy_tb_pkg::ec_tail_word(150.0e3), 100000, (1 << EC_BULK_W) - 1, cycles,
                  "tail at 150 kHz");
  random_walk_run(1'b1, dfy_tb_pkg::ec_tail_word(4.0e3), 1 << 13, 0, cycles, "tail at 4 kHz");
  random_walk_run(1'b0, dfy_tb_pkg::ec_tail_word(150.0e3), 100000, int'(EC_BULK_DEF), cycles,
                  "tail at 150 kHz");
  timing_bus.role_master = 1'b1;
  walk_crossings = 1'b0;
endtask

// Alternating slips a few cycles apart with forces between them, and leak steps. Every estimate
// is checked against the direct form of the coefficients as the model holds them after every
// realignment, D[n] = 8 + sum_k rho(w_k(n+1)) s[n-B-k] in 1/16 SAMPLE, within the bound that
// the document gives for coefficient events (Output correction):
//
//   |O - D[n]| <= the changes of rho of every tap and g in cycles n-79 to n+1
//               + the changes of rho(w_79) and rho(g) in cycles n-159 to n+1
//
// where a change is what a force, restart or leak step in the cycle before made beyond the slip
// shift. The first term is the transposed form's own lag for coefficients that changed while the
// sum was in flight, the second the error on the slip symbol. The estimate is O >> 4, so it must
// lie between the floors of (D - bound) / 16 and (D + bound) / 16. Without a change in the last
// 160 cycles that is the direct form exactly, even where forces wrote the values already held.
localparam int EventRing = 256;

logic event_same_values;
longint event_first;
longint event_w_prev[TAPS];
longint event_g_prev;
int event_pulse[EventRing];
logic event_force_seen[EventRing];
longint event_change[EventRing];
longint event_slip_change[EventRing];
longint event_checked;
longint event_exact;
longint event_forced_exact;
longint event_bounded;
longint event_bound_max;
longint event_deviation_max;
longint event_leak_changes;
int event_forces;
int event_changing_forces;
int event_runs;
int event_triples;

function automatic int event_slot(input longint t);
  return int'(((t % EventRing) + EventRing) % EventRing);
endfunction

function automatic longint magnitude_of(input longint v);
  return (v < 0) ? -v : v;
endfunction

task automatic event_reset_state();
  event_first = now;
  for (int k = 0; k < TAPS; k++) event_w_prev[k] = model_coef[k];
  event_g_prev = model_tail_gain;
  for (int i = 0; i < EventRing; i++) begin
    event_pulse[i] = 0;
    event_force_seen[i] = 1'b0;
    event_change[i] = 0;
    event_slip_change[i] = 0;
  end
  event_checked = 0;
  event_exact = 0;
  event_forced_exact = 0;
  event_bounded = 0;
  event_bound_max = 0;
  event_deviation_max = 0;
  event_leak_changes = 0;
  event_forces = 0;
  event_changing_forces = 0;
  event_runs = 0;
  event_triples = 0;
endtask

// Called at every rising edge before the model comparison, for the cycle that just ended: the
// change that shows in it, then the estimate of the sample two cycles back
task automatic event_estimate_check();
  longint c;
  longint n;
  longint total;
  longint slip_part;
  longint direct;
  longint direct_sample;
  longint bound;
  longint low;
  longint high;
  longint seen;
  logic forced;
  int realign;

  c = now;
  event_pulse[event_slot(c)] = (timing_bus.role_master && timing_bus.slip_fwd != timing_bus.slip_bwd) ?
      (timing_bus.slip_fwd ? 1 : -1) : 0;
  event_force_seen[event_slot(c)] = loop_bus.force_valid || loop_bus.restart;
  if (c <= event_first) return;

  // Change beyond the shift of the realignment in cycle c-1
  realign = event_pulse[event_slot(c-1-LAT_AFE_NOMINAL)];
  total = 0;
  slip_part = 0;
  for (int k = 0; k < TAPS; k++) begin
    longint shifted;
    longint d;
    if (realign > 0) shifted = (k == 0) ? 0 : event_w_prev[k-1];
    else if (realign < 0) shifted = (k == TAPS - 1) ? event_g_prev : event_w_prev[k+1];
    else shifted = event_w_prev[k];
    d = magnitude_of(chain_coef(longint'(model_coef[k])) - chain_coef(shifted));
    total += d;
    if (k == TAPS - 1) slip_part += d;
  end
  total += magnitude_of(chain_coef(model_tail_gain) - chain_coef(event_g_prev));
  slip_part += magnitude_of(chain_coef(model_tail_gain) - chain_coef(event_g_prev));
  event_change[event_slot(c)] = total;
  event_slip_change[event_slot(c)] = slip_part;
  if (event_same_values && total != 0) begin
    fail($sformatf("a force changed the coefficients by %0d chain LSB", total));
  end
  if (total != 0 && !event_force_seen[event_slot(c-1)]) event_leak_changes++;

  // Estimate of sample n against the direct form of the taps of cycle n+1
  n = c - LAT_FE_ECHO;
  if (c >= event_first + 2 * TAPS + 2) begin
    direct = direct_tap_sum(event_w_prev, n);
    direct_sample = clip_signed(direct >>> EC_CHAIN_FRAC, SAMPLE_W);
    bound = 0;
    for (longint t = n - (TAPS - 1); t <= n + 1; t++) bound += event_change[event_slot(t)];
    for (longint t = n - (2 * TAPS - 1); t <= n + 1; t++) bound += event_slip_change[event_slot(t)];
    forced = 1'b0;
    for (longint t = n - TAPS; t <= n; t++) if (event_force_seen[event_slot(t)]) forced = 1'b1;
    low = clip_signed((direct - bound) >>> EC_CHAIN_FRAC, SAMPLE_W);
    high = clip_signed((direct + bound) >>> EC_CHAIN_FRAC, SAMPLE_W);
    seen = longint'(seen_estimate());
    if (seen < low || seen > high) begin
      fail($sformatf(
           "estimate %0d for sample %0d, direct form %0d with a bound of %0d/16 allows %0d to %0d",
           seen, n, direct_sample, bound, low, high));
    end
    event_checked++;
    if (bound == 0) begin
      event_exact++;
      if (forced) event_forced_exact++;
    end else begin
      event_bounded++;
    end
    if (bound > event_bound_max) event_bound_max = bound;
    if (magnitude_of(seen - direct_sample) > event_deviation_max)
      event_deviation_max = magnitude_of(seen - direct_sample);
  end

  for (int k = 0; k < TAPS; k++) event_w_prev[k] = model_coef[k];
  event_g_prev = model_tail_gain;
endtask

// Every estimate since the check filled its windows was checked
task automatic expect_event_covered();
  if (event_checked != now - event_first - (2 * TAPS + 2)) fail("bound check skipped samples");
endtask

// Value a coefficient takes at the next edge without a force: the realignment of the present
// cycle applied to the model's coefficients. Index 80 to 126 names no coefficient.
function automatic longint event_held(input int index);
  int realign;
  realign = event_pulse[event_slot(now-LAT_AFE_NOMINAL)];
  if (index == EC_TAIL_INDEX) return model_tail_gain;
  if (index >= TAPS) return 0;
  if (realign > 0) return (index == 0) ? 0 : longint'(model_coef[index-1]);
  if (realign < 0) return (index == TAPS - 1) ? model_tail_gain : longint'(model_coef[index+1]);
  return longint'(model_coef[index]);
endfunction

// Mostly the last two taps and g, sometimes an index that names nothing
function automatic int event_index();
  int pick;
  pick = int'($urandom_range(99));
  if (pick < 30) return TAPS - 1;
  if (pick < 50) return TAPS - 2;
  if (pick < 65) return EC_TAIL_INDEX;
  if (pick < 70) return TAPS + int'($urandom_range(EC_TAIL_INDEX - TAPS - 1));
  return int'($urandom_range(TAPS - 1));
endfunction

// One clock of the walk, with a force if asked: the value held, or a small change of tap 79 or g
// and up to 3000 LSB on another tap
task automatic event_step(input int delta, input logic with_force);
  if (with_force) begin
    int index;
    longint value;
    index = event_index();
    value = event_held(index);
    if (!event_same_values && (index < TAPS || index == EC_TAIL_INDEX) && $urandom_range(3) != 0) begin
      longint change;
      change = (index == TAPS - 1) ? 1 + longint'($urandom_range(639)) :
          (index == EC_TAIL_INDEX) ? 1 + longint'($urandom_range(4095)) :
          1 + longint'($urandom_range(2999));
      value = clip_signed(value + ($urandom_range(1) ? change : -change), EC_COEF_W);
      event_changing_forces++;
    end
    loop_bus.force_valid = 1'b1;
    loop_bus.force_index = COEF_IDX_W'(index);
    loop_bus.force_data  = WORD_W'(value);
    event_forces++;
  end
  walk_step(delta);
  loop_bus.force_valid = 1'b0;
endtask

// Alternating crossings 1 to 8 cycles apart from the present side of the wrap. One force falls
// between the realignments of the second and third slips (or the first two), more at random.
task automatic event_run(input int slips, input int force_per_mille);
  int at[$];
  int last;
  int next;
  int pick;
  int from;
  int to;
  logic forced[];

  at.push_back(0);
  for (int i = 1; i < slips; i++) at.push_back(at[i-1] + 1 + int'($urandom_range(7)));
  last = at[slips-1] + LAT_AFE_NOMINAL + 1;
  forced = new[last + 1];
  for (int s = 0; s <= last; s++) forced[s] = chance(force_per_mille);
  from = at[(slips >= 3) ? 1 : 0] + LAT_AFE_NOMINAL;
  to = at[(slips >= 3) ? 2 : 1] + LAT_AFE_NOMINAL;
  pick = from + int'($urandom_range(to - from));
  forced[pick] = 1'b1;
  for (int i = 1; i + 1 < slips; i++) begin
    if ($urandom_range(1) == 0) begin
      from = at[i] + LAT_AFE_NOMINAL;
      to = at[i+1] + LAT_AFE_NOMINAL;
      pick = from + int'($urandom_range(to - from));
      forced[pick] = 1'b1;
    end
  end

  if (slips >= 3 && wrap_offset(walk_code) == -1) event_triples++;
  event_runs++;
  next = 0;
  for (int s = 0; s <= last; s++) begin
    int delta;
    delta = 0;
    if (next < slips && at[next] == s) begin
      delta = (walk_code == 0) ? -1 : 1;
      next++;
    end
    event_step(delta, forced[s]);
  end
endtask

// Runs of 2 to 12 slips, most of them three, with pauses of 0 to 160 cycles; a run that should
// start forward from above the wrap first goes once round the codes
task automatic event_walk(input longint cycles);
  longint start;
  start = now;
  walk_code = int'(PI_STEPS) - 1;
  walk_budget = 1 << 30;
  while (now - start < cycles) begin
    int slips;
    int pick;
    pick = int'($urandom_range(99));
    slips = (pick < 50) ? 3 : (pick < 62) ? 2 : (pick < 75) ? 4 : 5 + int'($urandom_range(7));
    if (walk_code == 0 && $urandom_range(2) != 0) begin
      while (walk_code != int'(PI_STEPS) - 1) event_step(chance(900) ? 1 : 0, chance(20));
    end
    event_run(slips, 60);
    repeat ((chance(700)) ? int'($urandom_range(80)) : int'($urandom_range(160))) begin
      event_step(0, chance(30));
    end
  end
  repeat (2 * TAPS + 8) event_step(0, 1'b0);
endtask

// Static taps with forces of the values held: every estimate equal to the direct form
task automatic event_same_run(input longint cycles);
  longint checked_before;
  longint held_before;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  set_tail(32'h0);
  set_leak(0, 0);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = 1'b1;
  tx_on = 1'b1;
  illegal_per_mille = 0;
  tick(2);
  for (int k = 0; k < TAPS; k++) begin
    direct_w[k] = longint'($urandom_range(6000)) - 3000;
    force_tap(k, direct_w[k]);
  end
  direct_g = longint'($urandom_range(4000000)) - 2000000;
  force_tap(EC_TAIL_INDEX, direct_g);
  tick(TAPS + 4);
  checked_before = direct_checked;
  held_before = direct_held;
  direct_from = now;
  direct_check = 1'b1;
  event_same_values = 1'b1;
  walk_slips = '{0, 0};
  walk_last_slip = -1;
  event_reset_state();
  event_check = 1'b1;
  repeat (2 * TAPS + 2) event_step(0, 1'b0);

  event_walk(cycles);
  walk_compare();
  event_check = 1'b0;
  direct_check = 1'b0;
  expect_event_covered();
  $display("ec_slip_event: forces of the values held, g %0d: %0d forward and %0d backward slips in %0d runs (%0d from a forward slip with three or more), %0d forces",
           direct_g, walk_slips[1], walk_slips[0], event_runs, event_triples, event_forces);
  $display("ec_slip_event:   %0d estimates equal to the direct form, %0d of them with a force from cycle n-80 to n",
           event_checked, event_forced_exact);
  expect_direct_covered(checked_before, held_before);
  if (event_exact != event_checked) fail("an estimate was not checked exactly");
  if (event_forced_exact == 0) fail("no estimate saw a force");
endtask

// Forces that change tap 79, g or another tap, and leak steps in TRAIN with a zero tap step.
// Taps 78, 79 and some others are large enough for the leak to move them by 2 or 3 LSB per visit.
task automatic event_change_run(input longint cycles, input logic zero_error, input int shift_low,
                                input int shift_high, input int interval_low);
  int leak_shift;
  int leak_interval;
  int wide_taps;
  string label;

  apply_reset(2);
  cfg_bus.ec.bulk_delay = EC_BULK_DEF;
  set_tail(32'h0);
  set_leak(0, 0);
  set_mode(MODE_HOLD, 0);
  timing_bus.role_master = 1'b1;
  tx_on = 1'b1;
  illegal_per_mille = 0;
  tick(2);
  leak_shift = shift_low + int'($urandom_range(shift_high - shift_low));
  leak_interval = interval_low + int'($urandom_range(4 - interval_low));
  // Large taps up to 2^15 chain LSB in all, so the estimate stays inside the SAMPLE range
  wide_taps = (1 << 21) / (3 << leak_shift);
  if (wide_taps > TAPS) wide_taps = TAPS;
  for (int k = 0; k < TAPS; k++) begin
    longint value;
    if (k >= TAPS - 2 || int'($urandom_range(TAPS - 1)) < wide_taps - 2) begin
      value = (longint'(2) << leak_shift) + longint'($urandom_range((1 << leak_shift) - 1));
      if ($urandom_range(1)) value = -value;
    end else begin
      value = longint'($urandom_range(6000)) - 3000;
    end
    force_tap(k, value);
  end
  force_tap(EC_TAIL_INDEX, longint'($urandom_range(4000000)) - 2000000);
  tick(TAPS + 4);
  event_same_values = 1'b0;
  walk_slips = '{0, 0};
  walk_last_slip = -1;
  event_reset_state();
  event_check = 1'b1;
  repeat (2 * TAPS + 2) event_step(0, 1'b0);

  // Zero error, or an error that the largest shift scales to nothing
  residual_source = zero_error ? RES_ZERO : RES_RANDOM;
  random_residual = 2000;
  set_leak(leak_shift, leak_interval);
  set_mode(MODE_TRAIN, zero_error ? 10 : (1 << SHIFT_W) - 1);
  event_walk(cycles);
  event_check = 1'b0;
  expect_event_covered();
  set_mode(MODE_HOLD, 0);
  set_leak(0, 0);
  residual_source = RES_ECHO;
  if (zero_error) label = "zero error";
  else label = "error at shift 31";
  $display("ec_slip_event: %s, leak shift %0d every %0d cycles: %0d forward and %0d backward slips in %0d runs (%0d from a forward slip with three or more), %0d forces (%0d changing a coefficient), %0d leak steps that moved a chain coefficient",
           label, leak_shift, leak_interval,
           walk_slips[1], walk_slips[0], event_runs, event_triples, event_forces,
           event_changing_forces, event_leak_changes);
  $display("ec_slip_event:   %0d estimates checked: %0d equal to the direct form, %0d within the bound (largest bound %0d/16 SAMPLE, largest difference %0d SAMPLE)",
           event_checked, event_exact, event_bounded, event_bound_max, event_deviation_max);
  if (event_bounded == 0 || event_leak_changes == 0) fail("no estimate saw a coefficient change");
endtask

task automatic test_slip_event();
  event_same_run(30000);
  event_change_run(20000, 1'b1, 14, 17, 1);
  event_change_run(20000, 1'b0, 18, 20, 2);
endtask

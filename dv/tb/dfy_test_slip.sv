// Master slips on the fixed chain: forced code walks with the far end following the code

// Err-bus cycle of the first sample taken at a new code, counted from the cycle the code shows it
localparam int SlipSampleToBus = LAT_AFE_NOMINAL + LAT_FE + LAT_FFE_PIPE + LAT_DFE;
localparam int SlipWalkCodes = 8;
// Decisions after a backward slip whose FFE or DFE span still reaches across the skipped symbol
localparam int SlipSpanAfter = (DFE_TAPS > FFE_TAPS - 1) ? DFE_TAPS : FFE_TAPS - 1;
// DFE error propagation allowed beyond that span
localparam int SlipPropagation = 4;
localparam int SlipBurstMax = 8;
localparam real SlipSnrTargetDb = 21.0;
localparam int SlipDwell = 300;
localparam int SlipRevolutionDwell = 40;

typedef struct {
  int symbol;
  bit placeholder;
  longint skipped_far;
} slip_entry_t;

// Slip tracking, sampled in the middle of each cycle
bit slip_tracking = 1'b0;
longint slip_cycle = 0;
logic [PI_W-1:0] slip_code_before = '0;
longint slip_last_code_change = 0;
longint slip_fwd_count = 0;
longint slip_bwd_count = 0;
longint slip_marks[$];
longint slip_mark_samples[$];
longint slip_repeats[$];
longint slip_repeat_samples[$];
slip_entry_t slip_queue[$];
bit slip_expect_valid = 1'b0;
slip_entry_t slip_expect_entry;
bit slip_expect_known = 1'b0;
longint slip_output_mismatches = 0;
string slip_first_mismatch = "";
longint slip_bus_mismatches = 0;
string slip_first_bus_mismatch = "";
longint slip_bubbles = 0;
longint slip_drains = 0;
int slip_max_occupancy = 0;
longint slip_placeholder_positions[$];
longint slip_placeholder_far[$];
longint slip_repeat_positions[$];
longint slip_cursor_mismatches = 0;

// Slicer SNR per code, over samples whose code and its neighbours were steady
real slip_code_signal[PI_STEPS];
real slip_code_error[PI_STEPS];
longint slip_code_count[PI_STEPS];
logic [PI_W-1:0] slip_code_ring[256];
longint slip_change_ring[256];

// Echo taps the canceller should hold, from the loads and the documented slip shift
logic [31:0] slip_ec_model[EC_TAPS];

task automatic slip_track_start();
  slip_cycle = 0;
  slip_code_before = pi_code;
  slip_last_code_change = -1000;
  slip_fwd_count = 0;
  slip_bwd_count = 0;
  slip_marks.delete();
  slip_mark_samples.delete();
  slip_repeats.delete();
  slip_repeat_samples.delete();
  slip_queue.delete();
  slip_expect_known = 1'b0;
  slip_output_mismatches = 0;
  slip_bus_mismatches = 0;
  slip_bubbles = 0;
  slip_drains = 0;
  slip_max_occupancy = 0;
  slip_placeholder_positions.delete();
  slip_placeholder_far.delete();
  slip_repeat_positions.delete();
  slip_cursor_mismatches = 0;
  for (int c = 0; c < PI_STEPS; c++) begin
    slip_code_signal[c] = 0.0;
    slip_code_error[c]  = 0.0;
    slip_code_count[c]  = 0;
  end
  slip_tracking = 1'b1;
endtask

function automatic void slip_note_output(input string text);
  slip_output_mismatches++;
  if (slip_first_mismatch.len() == 0) slip_first_mismatch = text;
endfunction

function automatic void slip_note_bus(input string text);
  slip_bus_mismatches++;
  if (slip_first_bus_mismatch.len() == 0) slip_first_bus_mismatch = text;
endfunction

always @(negedge clk) begin
  int code_step;
  int decision;
  int error;
  int level_d;
  bit marked;
  bit repeat_cycle;
  bit steady;
  longint sample_cycle;
  longint sample_index;
  slip_entry_t entry;

  if (slip_tracking && rst_n) begin
    slip_cycle++;

    // Wraps at the port; the sample of this cycle is line sample cycle - 1
    sample_index = u_line.cycle - 1;
    code_step = int'(PI_W'(pi_code - slip_code_before));
    if (code_step != 0) slip_last_code_change = slip_cycle;
    if (slip_code_before == PI_W'(PI_STEPS - 1) && pi_code == '0) begin
      slip_fwd_count++;
      slip_repeats.push_back(slip_cycle + SlipSampleToBus);
      slip_repeat_samples.push_back(sample_index);
    end
    if (slip_code_before == '0 && pi_code == PI_W'(PI_STEPS - 1)) begin
      slip_bwd_count++;
      slip_marks.push_back(slip_cycle + SlipSampleToBus + scenario_main_pos);
      slip_mark_samples.push_back(sample_index);
    end
    slip_code_before = pi_code;
    slip_code_ring[slip_cycle%256] = pi_code;
    slip_change_ring[slip_cycle%256] = slip_last_code_change;

    // Output stage against the documented elastic buffer
    if (slip_expect_known) begin
      if (rx_valid !== slip_expect_valid)
        slip_note_output(
            $sformatf("cycle %0d: rx_valid %b, expected %b", slip_cycle, rx_valid, slip_expect_valid
            ));
      else if (rx_valid && from_sym(rx_symbol) != slip_expect_entry.symbol)
        slip_note_output($sformatf(
                         "cycle %0d: rx_symbol %0d, expected %0d%s",
                         slip_cycle,
                         from_sym(
                             rx_symbol
                         ),
                         slip_expect_entry.symbol,
                         slip_expect_entry.placeholder ? " (placeholder)" : ""
                         ));
      if (rx_valid && slip_expect_valid && slip_expect_entry.placeholder) begin
        slip_placeholder_positions.push_back(longint'(u_monitor.rx_symbols.size()));
        slip_placeholder_far.push_back(slip_expect_entry.skipped_far);
      end
    end

    // A forward slip must drop exactly the repeated sample on the error bus
    repeat_cycle = slip_repeats.size() > 0 && slip_repeats[0] == slip_cycle;
    if (repeat_cycle) begin
      void'(slip_repeats.pop_front());
      sample_cycle = slip_repeat_samples.pop_front();
      if (u_line.far_at_cursor(sample_cycle) != u_line.far_at_cursor(sample_cycle - 1))
        slip_cursor_mismatches++;
      slip_repeat_positions.push_back(longint'(u_monitor.rx_symbols.size()));
    end
    if (u_dut.err_bus.valid === repeat_cycle)
      slip_note_bus($sformatf(
                    "cycle %0d: err_bus.valid %b, %s",
                    slip_cycle,
                    u_dut.err_bus.valid,
                    repeat_cycle ? "repeat sample expected invalid" : "expected valid"
                    ));

    marked = slip_marks.size() > 0 && slip_marks[0] == slip_cycle;
    if (marked) begin
      void'(slip_marks.pop_front());
      sample_cycle = slip_mark_samples.pop_front();
      entry.symbol = 0;
      entry.placeholder = 1'b1;
      entry.skipped_far = u_line.far_at_cursor(sample_cycle - 1) + 1;
      if (u_line.far_at_cursor(sample_cycle) != entry.skipped_far + 1) slip_cursor_mismatches++;
      if (u_dut.err_bus.valid === 1'b1) slip_queue.push_back(entry);
    end
    if (u_dut.err_bus.valid === 1'b1) begin
      entry.symbol = from_sym(u_dut.err_bus.decision);
      entry.placeholder = 1'b0;
      entry.skipped_far = -1;
      slip_queue.push_back(entry);
    end else if (slip_queue.size() > 0) slip_drains++;
    else slip_bubbles++;
    slip_expect_valid = slip_queue.size() > 0;
    if (slip_expect_valid) slip_expect_entry = slip_queue.pop_front();
    if (slip_queue.size() > slip_max_occupancy) slip_max_occupancy = slip_queue.size();
    slip_expect_known = 1'b1;

    // Slicer SNR of the sample taken SlipSampleToBus + p cycles ago, by its code
    sample_cycle = slip_cycle - SlipSampleToBus - scenario_main_pos;
    steady = sample_cycle > 300 &&
        slip_change_ring[(sample_cycle+4)%256] < sample_cycle - FFE_TAPS - DFE_TAPS;
    if (u_dut.err_bus.valid === 1'b1 && steady) begin
      decision = from_sym(u_dut.err_bus.decision);
      error = int'(u_dut.err_bus.error);
      level_d = scenario_level * decision;
      slip_code_signal[slip_code_ring[sample_cycle%256]] += real'(level_d) * real'(level_d);
      slip_code_error[slip_code_ring[sample_cycle%256]] += real'(error) * real'(error);
      slip_code_count[slip_code_ring[sample_cycle%256]]++;
    end
  end
end

// Ideal echo taps for a sampling phase given as a code that may run one UI past either end
// of the range; the extra UI moves every tap by one lag. The same arithmetic as the model's
// scenario: the echo response at the phase, through the coupling high-pass, 4 x 1024 per ADC LSB.
function automatic void slip_echo_taps(input int code, output logic [31:0] words[EC_TAPS]);
  int steps = int'(PI_STEPS);
  int phase = ((code % steps) + steps) % steps;
  int extra = (code - phase) / steps;
  int lags = scenario_bulk + EC_TAPS + 2;
  int point;
  real lowpass = 0.0;
  real input_value;
  real lag_value[];
  real word;

  lag_value = new[lags];
  for (int n = 0; n < lags; n++) begin
    point = (n - 1 - LAT_AFE_NOMINAL) * PI_STEPS + phase;
    input_value = (n >= 1 + LAT_AFE_NOMINAL && point < u_line.echo_points) ?
        u_line.echo_resp[point] * 512.0 : 0.0;
    lowpass += u_line.hp_alpha * (input_value - lowpass);
    lag_value[n] = input_value - lowpass;
  end
  for (int k = 0; k < EC_TAPS; k++) begin
    point = scenario_bulk + k + extra;
    word = (point >= 0 && point < lags) ? lag_value[point] * 4.0 * real'(1 << EC_COEF_FRAC) : 0.0;
    words[k] = 32'($rtoi(word + ((word < 0.0) ? -0.5 : 0.5)));
  end
endfunction

task automatic slip_load_echo(input int code);
  logic [31:0] words[EC_TAPS];
  slip_echo_taps(code, words);
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_write(REG_EC_COEF_BASE + 12'(4 * k), words[k]);
    slip_ec_model[k] = words[k];
  end
endtask

// Snapshot of the echo window against expected taps
task automatic echo_snapshot_compare(input logic [31:0] expected[EC_TAPS], output int wrong,
                                     output string first);
  logic [31:0] word;
  wrong = 0;
  first = "";
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + 12'(4 * k), word);
    if (word !== expected[k]) begin
      if (wrong == 0)
        first = $sformatf("tap %0d reads %0d, expected %0d", k, $signed(word), $signed(expected[k]));
      wrong++;
    end
  end
endtask

task automatic slip_check_echo(input string when);
  int wrong;
  string first;
  echo_snapshot_compare(slip_ec_model, wrong, first);
  if (wrong != 0) fail($sformatf("echo taps %s: %0d wrong, %s", when, wrong, first));
endtask

task automatic slip_shift_model(input int direction);
  if (direction > 0) begin
    for (int k = EC_TAPS - 1; k > 0; k--) slip_ec_model[k] = slip_ec_model[k-1];
    slip_ec_model[0] = '0;
  end else begin
    for (int k = 0; k < EC_TAPS - 1; k++) slip_ec_model[k] = slip_ec_model[k+1];
    slip_ec_model[EC_TAPS-1] = '0;
  end
endtask

// One code step with the force, the echo taps reloaded for every code because a strong echo
// leaves no margin for even one code of phase error. Before a wrap the taps are loaded for the
// code beyond it, so the crossing itself runs on exact taps and on the canceller's own shift,
// which the snapshot checks before anything reloads them.
task automatic slip_step(input int direction, input int dwell);
  int from = int'(pi_code);
  int target = (from + direction + PI_STEPS) % PI_STEPS;
  bit wraps = (direction > 0) ? (target == 0) : (target == PI_STEPS - 1);

  if (wraps) slip_load_echo(from + direction);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, target));
  wait_code(target);
  if (wraps) begin
    wait_cycles(LAT_AFE_NOMINAL + 4);
    slip_shift_model(direction);
    slip_check_echo(
        $sformatf("after the %s slip", (direction > 0) ? string'("forward") : string'("backward")));
  end
  slip_load_echo(target);
  wait_cycles(dwell);
endtask

task automatic slip_walk(input int direction, input int codes, input int dwell);
  repeat (codes) slip_step(direction, dwell);
endtask

// Walk without a wrap to a start code, the far end following
task automatic slip_walk_to(input int code);
  int distance;
  while (int'(pi_code) != code) begin
    distance = code - int'(pi_code);
    if (distance > 48) distance = 48;
    if (distance < -48) distance = -48;
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, int'(pi_code) + distance));
    wait_code(int'(pi_code) + distance);
  end
endtask

task automatic slip_setup(input int start_code);
  logic [31:0] words[EC_TAPS];
  int worst = 0;
  int difference;

  scenario_line("slip");
  if (!scenario_master) fail("slip tests need a master scenario");
  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);

  // Our echo taps must agree with the model's at its own code
  slip_echo_taps(scenario_pi_code, words);
  foreach (words[k]) begin
    difference = int'($signed(words[k])) - int'($signed(scenario_ec[k]));
    if (difference < 0) difference = -difference;
    if (difference > worst) worst = difference;
  end
  if (worst > 2) fail($sformatf("echo taps differ from the scenario by %0d words", worst));

  u_line.follow_code(1'b1);
  slip_walk_to(start_code);
  slip_load_echo(start_code);
  apb_write(REG_CNT_CLEAR, 32'((1 << CNT_SLIP_FWD) | (1 << CNT_SLIP_BWD)));
  wait_cycles(4 * EC_TAPS);
  u_recorder.start(out_folder, scenario_level);
  u_monitor.start();
  slip_track_start();
  wait_cycles(2000);
endtask

// Errors at the monitor, split into the windows of the slips
longint slip_errors_backward = 0;
longint slip_errors_placeholder = 0;
longint slip_errors_forward = 0;
longint slip_errors_other = 0;
int slip_worst_burst = 0;
string slip_first_other = "";

task automatic slip_count_errors();
  longint positions = longint'(u_monitor.rx_symbols.size());
  int burst[];
  bit wrong;
  bit placed;
  longint position;

  slip_errors_backward = 0;
  slip_errors_placeholder = 0;
  slip_errors_forward = 0;
  slip_errors_other = 0;
  slip_worst_burst = 0;
  burst = new[slip_placeholder_positions.size()];
  foreach (burst[i]) burst[i] = 0;

  for (longint n = 0; n < positions; n++) begin
    wrong = u_monitor.expected_at(n, u_monitor.lag) != u_monitor.received_at(n);
    if (!wrong) continue;
    placed = 1'b0;
    foreach (slip_placeholder_positions[i]) begin
      position = slip_placeholder_positions[i];
      if (n == position) begin
        slip_errors_placeholder++;
        placed = 1'b1;
      end else if (n >= position - scenario_main_pos &&
                   n <= position + SlipSpanAfter + SlipPropagation) begin
        slip_errors_backward++;
        burst[i]++;
        placed = 1'b1;
      end
    end
    if (placed) continue;
    foreach (slip_repeat_positions[i])
    if (n >= slip_repeat_positions[i] - FFE_TAPS && n <= slip_repeat_positions[i] + FFE_TAPS) begin
      slip_errors_forward++;
      placed = 1'b1;
      break;
    end
    if (placed) continue;
    slip_errors_other++;
    if (slip_first_other.len() == 0)
      slip_first_other = $sformatf(
          "position %0d: received %0d, far end sent %0d",
          n,
          u_monitor.received_at(
              n
          ),
          u_monitor.expected_at(
              n, u_monitor.lag
          )
      );
  end
  foreach (burst[i]) if (burst[i] > slip_worst_burst) slip_worst_burst = burst[i];
endtask

// Checks common to every slip test
task automatic slip_finish(input longint forward_errors_allowed);
  logic [31:0] forward_count;
  logic [31:0] backward_count;
  int lag_before;
  real worst_snr = 99.0;
  real best_snr = 0.0;
  int worst_code = -1;
  real snr;
  int fd;

  slip_tracking = 1'b0;
  u_recorder.stop();
  u_monitor.stop();
  u_monitor.write_files(out_folder);
  apb_read(REG_CNT_BASE + 12'(4 * CNT_SLIP_FWD), forward_count);
  apb_read(REG_CNT_BASE + 12'(4 * CNT_SLIP_BWD), backward_count);
  slip_count_errors();

  fd = $fopen({out_folder, "snr_by_code.txt"}, "w");
  for (int c = 0; c < PI_STEPS; c++) begin
    if (slip_code_count[c] < 100 || slip_code_error[c] <= 0.0) continue;
    snr = 10.0 * $log10(slip_code_signal[c] / slip_code_error[c]);
    $fdisplay(fd, "%0d %0d %.2f", c, slip_code_count[c], snr);
    if (snr < worst_snr) begin
      worst_snr  = snr;
      worst_code = c;
    end
    if (snr > best_snr) best_snr = snr;
  end
  $fclose(fd);

  note_link_figures();
  u_recorder.note("slips_forward", $sformatf("%0d", slip_fwd_count));
  u_recorder.note("slips_backward", $sformatf("%0d", slip_bwd_count));
  u_recorder.note("cnt_slip_fwd", $sformatf("%0d", forward_count[15:0]));
  u_recorder.note("cnt_slip_bwd", $sformatf("%0d", backward_count[15:0]));
  u_recorder.note("rx_bubbles", $sformatf("%0d", slip_bubbles));
  u_recorder.note("buffer_drains", $sformatf("%0d", slip_drains));
  u_recorder.note("errors_placeholder", $sformatf("%0d", slip_errors_placeholder));
  u_recorder.note("errors_backward_burst", $sformatf("%0d", slip_errors_backward));
  u_recorder.note("worst_burst", $sformatf("%0d", slip_worst_burst));
  u_recorder.note("errors_forward", $sformatf("%0d", slip_errors_forward));
  u_recorder.note("errors_other", $sformatf("%0d", slip_errors_other));
  u_recorder.note("snr_code_worst", $sformatf("%.2f", worst_snr));
  u_recorder.note("snr_code_worst_at", $sformatf("%0d", worst_code));
  u_recorder.note("snr_code_best", $sformatf("%.2f", best_snr));
  $display("%s: %0d forward and %0d backward slips (counters %0d, %0d), %0d bubbles, %0d drains",
           test_name, slip_fwd_count, slip_bwd_count, forward_count[15:0], backward_count[15:0],
           slip_bubbles, slip_drains);
  $display(
      "%s: %0d symbols, errors: %0d placeholders, %0d in backward bursts (worst %0d), %0d near forward slips, %0d elsewhere, %0d realigns, lag %0d",
      test_name, u_monitor.checked, slip_errors_placeholder, slip_errors_backward,
      slip_worst_burst, slip_errors_forward, slip_errors_other, u_monitor.realigns, u_monitor.lag);
  $display("%s: slicer SNR %.2f dB overall, per code %.2f (code %0d) to %.2f dB", test_name,
           u_recorder.snr_db(), worst_snr, worst_code, best_snr);

  if (!u_monitor.aligned) fail("receive stream never aligned with the far-end symbols");
  if (slip_cursor_mismatches != 0)
    fail("line model: a slip did not repeat or skip one far-end symbol");
  if (slip_bus_mismatches != 0)
    fail($sformatf(
         "%0d error-bus valid mismatches, first %s", slip_bus_mismatches, slip_first_bus_mismatch));
  if (slip_output_mismatches != 0)
    fail($sformatf(
         "%0d output mismatches against the elastic buffer, first %s",
         slip_output_mismatches,
         slip_first_mismatch
         ));
  if (u_monitor.realigns != 0)
    fail($sformatf("PCS monitor realigned %0d times", u_monitor.realigns));
  if (forward_count[15:0] != 16'(slip_fwd_count) || backward_count[15:0] != 16'(slip_bwd_count))
    fail($sformatf(
         "slip counters %0d forward, %0d backward, the port showed %0d and %0d",
         forward_count[15:0],
         backward_count[15:0],
         slip_fwd_count,
         slip_bwd_count
         ));
  foreach (slip_placeholder_positions[i])
    if (u_monitor.far_start + slip_placeholder_positions[i] + u_monitor.lag != slip_placeholder_far[i])
      fail($sformatf(
           "placeholder %0d stands for far symbol %0d, the skipped one is %0d",
           i,
           u_monitor.far_start + slip_placeholder_positions[i] + u_monitor.lag,
           slip_placeholder_far[i]
           ));
  if (slip_placeholder_positions.size() != slip_bwd_count)
    fail(
        $sformatf(
        "%0d placeholders for %0d backward slips", slip_placeholder_positions.size(), slip_bwd_count
        ));
  if (slip_errors_other != 0)
    fail($sformatf(
         "%0d symbol errors away from the slips, first at %s", slip_errors_other, slip_first_other
         ));
  if (slip_errors_forward > forward_errors_allowed)
    fail($sformatf(
         "%0d symbol errors around the forward slips, %0d allowed",
         slip_errors_forward,
         forward_errors_allowed
         ));
  if (slip_worst_burst > SlipBurstMax)
    fail($sformatf(
         "%0d symbol errors after one backward slip, %0d allowed", slip_worst_burst, SlipBurstMax));
  if (worst_code >= 0 && worst_snr < SlipSnrTargetDb)
    fail($sformatf(
         "slicer SNR %.2f dB at code %0d, target %.1f dB", worst_snr, worst_code, SlipSnrTargetDb));
endtask

// One forward slip: exactly one bubble, no symbol lost, no error
task automatic test_slip_fwd();
  slip_setup(PI_STEPS - SlipWalkCodes);
  slip_walk(1, 2 * SlipWalkCodes, SlipDwell);
  wait_cycles(2000);
  slip_finish(0);
  if (slip_fwd_count != 1 || slip_bwd_count != 0) fail("expected one forward slip");
  if (slip_bubbles != 1) fail($sformatf("%0d bubbles at rx_valid, expected 1", slip_bubbles));
endtask

// One backward slip with its placeholder, then a forward slip that drains the buffer
task automatic test_slip_bwd();
  slip_setup(SlipWalkCodes);
  slip_walk(-1, 2 * SlipWalkCodes, SlipDwell);
  wait_cycles(2000);
  if (slip_max_occupancy != 1)
    fail($sformatf("elastic buffer model holds %0d after the backward slip", slip_max_occupancy));
  slip_walk(1, 2 * SlipWalkCodes, SlipDwell);
  wait_cycles(2000);
  slip_finish(0);
  if (slip_fwd_count != 1 || slip_bwd_count != 1) fail("expected one slip in each direction");
  if (slip_bubbles != 0) fail($sformatf("%0d bubbles at rx_valid, expected none", slip_bubbles));
  if (slip_drains != 1) fail($sformatf("%0d buffer drains, expected 1", slip_drains));
endtask

// Two net revolutions each way

task automatic test_slip_revolutions();
  slip_setup(SlipWalkCodes / 2);
  slip_walk(-1, 2 * PI_STEPS, SlipRevolutionDwell);
  slip_walk(1, 4 * PI_STEPS, SlipRevolutionDwell);
  slip_walk(-1, 2 * PI_STEPS, SlipRevolutionDwell);
  wait_cycles(2000);
  slip_finish(0);
  if (slip_fwd_count != 4 || slip_bwd_count != 4)
    fail($sformatf(
         "%0d forward and %0d backward slips, expected 4 and 4", slip_fwd_count, slip_bwd_count));
  if (slip_bubbles != 2 || slip_drains != 2)
    fail($sformatf("%0d bubbles and %0d drains, expected 2 and 2", slip_bubbles, slip_drains));
endtask

`include "dfy_test_sweep.sv"

task automatic test_slip(input string name);
  case (name)
    "slip_fwd": test_slip_fwd();
    "slip_bwd": test_slip_bwd();
    "slip_revolutions": test_slip_revolutions();
    default: test_code_sweep();
  endcase
endtask

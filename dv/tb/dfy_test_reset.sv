// Soft reset and rst_n in mid-traffic, PI force walks
task automatic setup_fixed_link();
  scenario_line("fixed link");
  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
endtask

// Cycle log of the ports for the first-sample and counter checks
localparam int ResetRing = 4096;
longint reset_cycle = 0;
int reset_adc[ResetRing];
bit reset_err_valid[ResetRing];
int reset_slicer_in[ResetRing];
bit reset_rx_valid[ResetRing];
bit reset_link_ok[ResetRing];
bit reset_irq[ResetRing];
int reset_rx_symbol[ResetRing];
longint reset_illegal_sent = 0;
longint reset_illegal_upto[ResetRing];
longint ctrl_access = -1;
longint counter_access = -1;
longint reset_release = -1;
bit reset_before = 1'b0;

always @(posedge clk) begin
  int slot;
  slot = int'(reset_cycle % ResetRing);
  reset_adc[slot] = int'($signed(adc_data));
  reset_err_valid[slot] = u_dut.err_bus.valid;
  reset_slicer_in[slot] = int'($signed(u_dut.err_bus.slicer_in));
  reset_rx_valid[slot] = rx_valid;
  reset_link_ok[slot] = link_ok;
  reset_irq[slot] = irq;
  reset_rx_symbol[slot] = from_sym(rx_symbol);
  if (tx_symbol == SYM_ILLEGAL) reset_illegal_sent++;
  reset_illegal_upto[slot] = reset_illegal_sent;
  if (rst_n && !reset_before) reset_release = reset_cycle;
  reset_before = rst_n;
  if (psel && penable && pready) begin
    if (pwrite && paddr == REG_CTRL) ctrl_access = reset_cycle;
    if (!pwrite && paddr == REG_CNT_BASE + APB_ADDR_W'(4 * CNT_ILLEGAL_TX))
      counter_access = reset_cycle;
  end
  reset_cycle++;
end

// rx_symbol in every cycle with rx_valid low, from the first reset edge on. Gaps are the cycles with
// rx_valid low right after a valid one, which includes a forward-slip bubble.
longint rx_idle_cycles = 0;
longint rx_idle_nonzero = 0;
longint rx_idle_gaps = 0;
bit rx_idle_armed = 1'b0;
logic rx_valid_last = 1'b0;

always @(posedge clk) begin
  if (rx_idle_armed && rx_valid === 1'b0) begin
    rx_idle_cycles++;
    if (rx_valid_last) rx_idle_gaps++;
    if (rx_symbol !== SYM_ZERO) rx_idle_nonzero++;
  end
  if (!rst_n) rx_idle_armed = 1'b1;
  rx_valid_last = rx_valid;
end

task automatic expect_rx_idle_zero(input bit with_gaps);
  $display("rx_symbol with rx_valid low: %0d cycles, %0d after a valid cycle, %0d not 0", rx_idle_cycles,
           rx_idle_gaps, rx_idle_nonzero);
  if (rx_idle_cycles == 0 || (with_gaps && rx_idle_gaps == 0))
    fail("no cycle with rx_valid low where the test needs one");
  if (rx_idle_nonzero != 0)
    fail($sformatf("rx_symbol not 0 in %0d cycles with rx_valid low", rx_idle_nonzero));
endtask

function automatic int reset_ring(input longint cycle);
  return int'(cycle % ResetRing);
endfunction

// Illegal codes sent in cycles first to last
function automatic longint illegal_between(input longint first, input longint last);
  if (last < first) return 0;
  return reset_illegal_upto[reset_ring(last)] - reset_illegal_upto[reset_ring(first-1)];
endfunction

// The sample on adc_data in the first cycle after a reset must reach the error bus 11 + p cycles
// later and rx_symbol one cycle after that. With the units just out of reset, the AGC gain forced
// to 1.0 and every loop held, the slicer input is the anchored main tap times the ADC code.
task automatic expect_first_samples(input longint first_cycle, input int samples,
                                    input int main_value, input int main_pos, input int level,
                                    input bit check_rx);
  longint lag = longint'(LAT_FE + LAT_FFE_PIPE + LAT_DFE) + longint'(main_pos);
  int slot;
  int expected;
  int decision;

  wait_cycles(lag + samples + 4);

  // The p decisions ahead of it come from the cleared delay line
  for (int j = -main_pos; j < 0; j++) begin
    slot = reset_ring(first_cycle + lag + j);
    if (!reset_err_valid[slot] || reset_slicer_in[slot] != 0)
      fail($sformatf(
           "decision %0d after the reset: valid %b, slicer input %0d, expected 0 from the cleared line",
           j + main_pos,
           reset_err_valid[slot],
           reset_slicer_in[slot]
           ));
    if (!check_rx) continue;
    slot = reset_ring(first_cycle + lag + j + LAT_RX_OUT);
    if (!reset_rx_valid[slot] || reset_rx_symbol[slot] != 0)
      fail($sformatf(
           "rx_valid %b rx_symbol %0d for decision %0d after the reset, expected a valid 0",
           reset_rx_valid[slot],
           reset_rx_symbol[slot],
           j + main_pos
           ));
  end

  for (int j = 0; j < samples; j++) begin
    slot = reset_ring(first_cycle + lag + j);
    expected = int'(sat_z(32'(((main_value * reset_adc[reset_ring(first_cycle+j)]) >>> 12))));
    if (!reset_err_valid[slot])
      fail($sformatf("sample %0d after the reset missing on the error bus %0d cycles later", j, lag
           ));
    if (reset_slicer_in[slot] != expected)
      fail($sformatf(
           "sample %0d after the reset: ADC %0d, slicer input %0d, expected %0d",
           j,
           reset_adc[reset_ring(
               first_cycle+j
           )],
           reset_slicer_in[slot],
           expected
           ));
    if (!check_rx) continue;
    decision = (2 * expected > level) ? 1 : ((2 * expected < -level) ? -1 : 0);
    slot = reset_ring(first_cycle + lag + j + LAT_RX_OUT);
    if (!reset_rx_valid[slot]) fail($sformatf("rx_valid low for sample %0d after the reset", j));
    if (2 * expected != level && 2 * expected != -level && reset_rx_symbol[slot] != decision)
      fail($sformatf(
           "rx_symbol %0d for sample %0d after the reset, expected %0d",
           reset_rx_symbol[slot],
           j,
           decision
           ));
  end
endtask

task automatic wait_code(input int code);
  int cycles = 0;
  while (pi_code != PI_W'(code)) begin
    @(posedge clk);
    cycles++;
    if (cycles > 2 * PI_STEPS) fail($sformatf("pi_code stuck at %0d, forced %0d", pi_code, code));
  end
endtask

task automatic wait_link_up(input longint limit);
  longint cycles = 0;
  while (link_ok !== 1'b1) begin
    @(posedge clk);
    cycles++;
    if (cycles > limit) fail("link_ok never rose on the fixed chain in manual mode");
  end
endtask

// One transfer driven around an rst_n pulse of ResetCutCycles cycles, with its setup phase in cycle
// setup_cycle counted from the first reset cycle (-1 puts the access phase in that cycle). The
// master keeps it on the bus, and it must complete in the second cycle after the pulse, one wait
// state after the first. The BFM is bypassed because it allows no wait state.
localparam int ResetCutCycles = 4;

task automatic reset_cut_transfer(input logic [APB_ADDR_W-1:0] addr, input logic write,
                                  input logic [31:0] write_data, input int setup_cycle,
                                  output logic [31:0] read_data);
  int first = (setup_cycle < 0) ? setup_cycle : 0;
  int done = ResetCutCycles + 1;

  if (rx_valid !== 1'b1) fail("rst_n pulse expected in mid-traffic, rx_valid low");
  for (int n = first; n <= done; n++) begin
    @(posedge clk);
    rst_n <= !(n >= 0 && n < ResetCutCycles);
    if (n == setup_cycle) begin
      apb.paddr <= addr;
      apb.pwrite <= write;
      apb.pwdata <= write ? write_data : '0;
      apb.psel <= 1'b1;
      apb.penable <= 1'b0;
    end
    if (n == setup_cycle + 1) apb.penable <= 1'b1;

    @(negedge clk);
    if (pready !== (n == done))
      fail($sformatf(
           "%s 0x%03h around rst_n (setup in cycle %0d): pready %b in cycle %0d, expected only in %0d",
           write ? "write" : "read",
           addr,
           setup_cycle,
           pready,
           n,
           done
           ));
    if (n == done) begin
      read_data = prdata;
      if (pslverr !== 1'b0) fail($sformatf("transfer 0x%03h around rst_n: pslverr", addr));
    end
  end

  @(posedge clk);
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
  apb.pwdata <= '0;
endtask

task automatic restart_traffic();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
endtask

task automatic expect_clean_run(input longint count, input string phase);
  u_monitor.start();
  wait_cycles(count);
  u_monitor.stop();
  if (!u_monitor.aligned) fail($sformatf("%s: receive stream never aligned", phase));
  if (u_monitor.errors != 0) fail($sformatf("%s: %0d symbol errors", phase, u_monitor.errors));
endtask

task automatic test_soft_reset();
  loop_mode_e modes[NUM_LOOPS];
  logic [PI_W-1:0] held_code;
  logic [31:0] ctrl_run;
  logic [31:0] data;
  logic [31:0] count_before;
  logic [31:0] count_held;
  logic [31:0] count_after;
  logic [31:0] retrains;
  logic [31:0] counts[NUM_CNT];
  longint read_before;
  longint soft_set;
  longint soft_clear;
  longint first_cycle;
  longint expected_count;

  setup_fixed_link();
  u_phy.illegal_every = 97;
  expect_clean_run(symbols, "before soft reset");
  ctrl_run = 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE));

  // Link up in manual mode, LINK_DOWN the only enabled interrupt
  wait_link_up(4 * symbols);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LINK_DOWN));
  apb_read(REG_CNT_BASE + 4 * CNT_RETRAIN, retrains);

  // An illegal code in every clock around the setting write. The code of its access phase still
  // counts, although its event reaches the bank in the first cycle of soft reset, and the next does not.
  u_phy.illegal_every = 1;
  apb_read(REG_CNT_BASE + 4 * CNT_ILLEGAL_TX, count_before);
  wait_cycles(1);
  read_before = counter_access;
  if (count_before == 0) fail("CNT_ILLEGAL_TX 0 with illegal codes on tx_symbol");

  held_code = pi_code;
  apb_write(REG_CTRL, ctrl_run | 32'(1 << CTRL_SOFT_RESET));
  wait_cycles(2);
  u_phy.illegal_every = 97;
  wait_cycles(2);
  soft_set = ctrl_access;
  if (illegal_between(soft_set, soft_set + 1) != 2)
    fail("no illegal code in the access phase of the soft-reset write or the cycle after it");

  // Outputs: rx_valid and link_ok from the second cycle, LINK_DOWN and irq after link_ok falls
  if (!reset_link_ok[reset_ring(soft_set)] || !reset_rx_valid[reset_ring(soft_set)])
    fail("link_ok or rx_valid low in the access phase of the soft-reset write");
  if (!reset_link_ok[reset_ring(soft_set+1)] || !reset_rx_valid[reset_ring(soft_set+1)])
    fail("link_ok or rx_valid fell in the first cycle of soft reset, the registers hold until its edge");
  for (longint c = soft_set + 2; c <= soft_set + 3; c++)
    if (reset_link_ok[reset_ring(c)] || reset_rx_valid[reset_ring(c)])
      fail($sformatf("link_ok or rx_valid high in cycle %0d of soft reset", c - soft_set));
  if (reset_irq[reset_ring(soft_set)] || reset_irq[reset_ring(soft_set+1)])
    fail("irq high before link_ok fell");
  if (!reset_irq[reset_ring(soft_set+3)]) fail("irq low in the third cycle of soft reset");
  if (rx_valid !== 1'b0 || link_ok !== 1'b0) fail("rx_valid or link_ok high in soft reset");
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_LINK_DOWN), 32'(1 << IRQ_LINK_DOWN));
  for (int k = 0; k < NUM_CNT; k++) apb_read(REG_CNT_BASE + APB_ADDR_W'(4 * k), counts[k]);

  // Requests to units in reset fail and have no effect, the bank answers normally
  apb_read_expect(REG_ID, ID_VALUE);
  apb_read_expect(REG_CTRL, ctrl_run | 32'(1 << CTRL_SOFT_RESET), 32'h7);
  apb_read(REG_EC_COEF_BASE, data, 1'b1);
  apb_read(REG_FFE_COEF_BASE + 4 * (FFE_TAPS - 1), data, 1'b1);
  apb_read(REG_DFE_COEF_BASE, data, 1'b1);
  apb_write(REG_EC_COEF_BASE + 4 * 5, 32'h0001_0000, 1'b1);
  apb_write(REG_FFE_COEF_BASE, 32'd0, 1'b1);
  apb_write(REG_DFE_COEF_BASE + 4, 32'h0000_1000, 1'b1);
  apb_write(REG_AGC_GAIN, 32'd2048, 1'b1);
  apb_write(REG_OFFSET, 32'd64, 1'b1);
  apb_write(REG_BW, 32'd64, 1'b1);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT), 1'b1);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN), 1'b1);
  apb_write(REG_CMD, 32'((1 << CMD_RETRAIN) | (1 << CMD_SNAPSHOT)), 1'b1);
  apb_write(REG_CMD, '0);
  apb_read_expect(REG_AGC_GAIN, '0, '1, 1'b1);
  apb_read_expect(REG_OFFSET, '0, '1, 1'b1);
  apb_read_expect(REG_BW, '0, '1, 1'b1);
  apb_read_expect(REG_STATUS, '0, '1, 1'b1);
  apb_read_expect(REG_PI_CODE, 32'(held_code));
  apb_read_expect(REG_SNAP_STATUS, '0, 32'h0001_0000);
  apb_read_expect(REG_IRQ_STATUS, '0, 32'(1 << IRQ_SNAP_DONE));
  apb_read_expect(REG_CNT_BASE + 4 * CNT_RETRAIN, retrains);
  apb_read(REG_CNT_BASE + 4 * CNT_ILLEGAL_TX, count_held);

  // Every loop held and the AGC gain forced to 1.0, so the first samples are checked exactly.
  // pi_code holds against a force as well.
  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 1024));
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, int'(PI_W'(held_code + 7'd40))));
  repeat (200) begin
    @(posedge clk);
    if (pi_code !== held_code)
      fail($sformatf("pi_code moved from %0d to %0d in soft reset", held_code, pi_code));
    if (rx_valid !== 1'b0) fail("rx_valid high in soft reset");
    if (irq !== 1'b1) fail("irq low in soft reset with LINK_DOWN set and enabled");
  end
  apb_write(REG_FORCE_PI, '0);
  for (int k = 0; k < NUM_CNT; k++) apb_read_expect(REG_CNT_BASE + APB_ADDR_W'(4 * k), counts[k]);
  apb_write(REG_IRQ_ENABLE, '0);

  // An access and a sample in the first cycle after soft reset
  apb_write(REG_CTRL, ctrl_run);
  apb.back_to_back();
  apb_read_expect(REG_STATUS, 32'(SEQ_MANUAL) | (32'(role_master) << STATUS_ROLE_MASTER));
  cover_apb_first_cycle++;
  if (pi_code !== held_code) fail("pi_code moved when soft reset ended");
  soft_clear  = ctrl_access;
  first_cycle = soft_clear + 1;
  expect_first_samples(first_cycle, 16, scenario_main_value, scenario_main_pos, scenario_level,
                       1'b1);

  // Counters kept: an illegal code in cycle c is counted from cycle c + 2, and none sent after the
  // access phase of the soft-reset write up to that of the write that ends it is counted.
  u_phy.illegal_every = 0;
  wait_cycles(8);
  apb_read(REG_CNT_BASE + 4 * CNT_ILLEGAL_TX, count_after);
  wait_cycles(1);
  expected_count = longint'(count_before) + illegal_between(read_before - 1, soft_set) +
      illegal_between(soft_clear + 1, counter_access - 2);
  if (longint'(count_after) != expected_count)
    fail($sformatf(
         "CNT_ILLEGAL_TX %0d across soft reset, expected %0d (%0d before, %0d held)",
         count_after,
         expected_count,
         count_before,
         count_held
         ));

  configure_manual(scenario_ofs_mode != 0);
  wait_cycles(4 * EC_TAPS);
  expect_clean_run(symbols, "after soft reset");

  // rst_n cuts a snapshot write in its access phase. It completes after the pulse and acts on the
  // reset values, so the sequence count restarts from 0.
  reset_cut_transfer(REG_CMD, 1'b1, 32'(1 << CMD_SNAPSHOT), -1, data);
  apb_read_expect(REG_SNAP_STATUS, 32'h0001_0001);
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE), 32'(1 << IRQ_SNAP_DONE));

  // A read whose setup phase falls in rst_n sees the reset value
  restart_traffic();
  apb_write(REG_MSE_CFG, 32'd3);
  reset_cut_transfer(REG_MSE_CFG, 1'b0, '0, 2, data);
  if (data !== 32'd7) fail($sformatf("MSE_CFG read across rst_n returned %0d, reset value 7", data));
  if (pi_code !== '0) fail($sformatf("pi_code %0d after rst_n, expected 0", pi_code));

  // rst_n in mid-traffic, an access and a sample in the first cycle after it
  restart_traffic();
  apply_reset(5);
  apb.back_to_back();
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 1024));
  cover_apb_first_cycle++;
  first_cycle = reset_release;
  if (pi_code !== '0) fail($sformatf("pi_code %0d after rst_n, expected 0", pi_code));
  apb_read_expect(REG_CNT_BASE + 4 * CNT_ILLEGAL_TX, '0);
  apb_read_expect(REG_CTRL, 32'(1 << CTRL_ENABLE));
  expect_first_samples(first_cycle, 4, FFE_MAIN_VALUE_DEF, FFE_MAIN_POS_DEF, SLICER_LEVEL_DEF,
                       1'b0);

  restart_traffic();
  expect_clean_run(symbols, "after rst_n");
  expect_rx_idle_zero(1'b1);
endtask

// Every walk is checked by the clock generator, which fails on a step of more than one code
task automatic test_pi_force();
  int codes[4] = '{1, 40, 64, 100};
  logic [PI_W-1:0] held_code;

  setup_fixed_link();
  foreach (codes[i]) begin
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, codes[i]));
    wait_code(codes[i]);
    wait_cycles(100);
  end

  held_code = pi_code;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
  wait_cycles(100);
  if (pi_code !== held_code) fail("pi_code moved in soft reset");
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  wait_cycles(100);
  lowered_freq_limit();
endtask

// A FREQ_LIMIT lowered below the frequency that the loop holds clamps it at the next update, which
// counts in CNT_SAT_TR. The far end moves to +200 ppm and the slave's loop pulls in on gears 0 and 1
// around a centre of 0, which the forced code of the setup leaves.
localparam real FreqLimitPpm = 200.0;
localparam int FreqLimitGear0 = 2048;
localparam int FreqLimitGear1 = 16384;
localparam int FreqLimitStep = 1 << 17;
localparam int FreqLimitQuiet = 200;

task automatic lowered_freq_limit();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;
  logic [31:0] count_before;
  logic [31:0] count_after;
  int freq_before;
  int freq_after;
  int window_edge;

  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  u_line.retime(FreqLimitPpm);
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  modes[LOOP_TR] = MODE_TRACK;
  apb_write(REG_FORCE_PI, force_pi_word(1'b0, scenario_pi_code));
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(FreqLimitGear0);
  apb_write(REG_MANUAL_MODE, manual_word(modes, 1));
  wait_cycles(FreqLimitGear1);

  apb_read(REG_FREQ, word);
  freq_before = int'($signed(word));
  // The far end's +200 ppm reads as a negative FREQ
  window_edge = (freq_before < 0) ? -FreqLimitStep : FreqLimitStep;
  if (freq_before <= FreqLimitStep + FreqLimitStep / 4 && freq_before >= -FreqLimitStep - FreqLimitStep / 4)
    fail($sformatf("FREQ %0d after the pull-in to %.0f ppm, not above the lowered limit of %0d",
                   freq_before, FreqLimitPpm, FreqLimitStep));
  // Inside the old window the loop clamps nothing
  apb_read(REG_CNT_BASE + 4 * CNT_SAT_TR, count_before);
  wait_cycles(FreqLimitQuiet);
  apb_read(REG_CNT_BASE + 4 * CNT_SAT_TR, count_after);
  if (count_after != count_before)
    fail($sformatf("CNT_SAT_TR moved from %0d to %0d inside the old frequency window", count_before,
                   count_after));
  apb.update(REG_TR_CFG, 32'(((1 << TR_FREQ_LIMIT_W) - 1) << TR_CFG_FREQ_LIMIT_LSB),
             32'(1 << TR_CFG_FREQ_LIMIT_LSB));
  wait_cycles(8);
  apb_read(REG_FREQ, word);
  freq_after = int'($signed(word));
  apb_read(REG_CNT_BASE + 4 * CNT_SAT_TR, count_after);
  $display("FREQ_LIMIT lowered to 1: FREQ %0d before, %0d after, CNT_SAT_TR %0d to %0d", freq_before,
           freq_after, count_before, count_after);
  // The loop still pushes outwards, so FREQ stays at the edge apart from the steps back since the clamp
  if (freq_after > FreqLimitStep || freq_after < -FreqLimitStep ||
      (window_edge - freq_after) * (window_edge < 0 ? -1 : 1) > FreqLimitStep / 8)
    fail($sformatf("FREQ %0d after FREQ_LIMIT was lowered to 1, expected near the window edge %0d",
                   freq_after, window_edge));
  if (count_after <= count_before) fail("no CNT_SAT_TR count after FREQ_LIMIT clamped FREQ");

  u_line.retime(0.0);
  apb.update(REG_TR_CFG, 32'(((1 << TR_FREQ_LIMIT_W) - 1) << TR_CFG_FREQ_LIMIT_LSB),
             32'(4 << TR_CFG_FREQ_LIMIT_LSB));
endtask

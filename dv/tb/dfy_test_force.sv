// Forces outside and inside the range of every loop: stored value, saturation counter and interrupt
localparam logic [31:0] ForceMaxSigned24 = 32'h007F_FFFF;
localparam logic [31:0] ForceMinSigned24 = 32'hFF80_0000;
localparam logic [31:0] ForceMaxSigned20 = 32'h0007_FFFF;
localparam logic [31:0] ForceMinSigned20 = 32'hFFF8_0000;
localparam int ForceDfeIndex = 3;
localparam int ForceFfeIndex = 0;

string force_failures[$];
int force_checks = 0;

function automatic void force_expect(input bit ok, input string reason);
  force_checks++;
  if (!ok) begin
    force_failures.push_back(reason);
    $display("force: FAIL %s", reason);
  end
endfunction

// APB access that reports pslverr instead of ending the test. chain starts the setup phase in the
// cycle after the previous access phase.
task automatic force_transfer(input logic [APB_ADDR_W-1:0] addr, input bit write,
                              input logic [31:0] word, output logic [31:0] data, output bit error,
                              input bit chain = 1'b0);
  logic raw_error;
  if (chain) apb.back_to_back();
  apb.transfer(addr, write, word, data, raw_error);
  error = raw_error;
endtask

task automatic force_counter(input cnt_e index, output int value, input bit chain = 1'b0);
  logic [31:0] word;
  bit error;
  force_transfer(REG_CNT_BASE + 12'(4 * int'(index)), 1'b0, '0, word, error, chain);
  value = int'(word[CNT_W-1:0]);
endtask

// Write one force word, read its counter in the very next transfer, then the stored value, either
// through a snapshot (coefficient window) or directly (front-end registers)
task automatic force_one(input string name, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] word, input logic [31:0] expected, input cnt_e counter,
                         input bit window, input bit clamps);
  int count_before;
  int count_after;
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] unused;
  bit error;

  force_counter(counter, count_before);
  force_transfer(addr, 1'b1, word, unused, error);
  force_counter(counter, count_after, 1'b1);
  force_expect(!error, $sformatf("%s: write 0x%08h to 0x%03h got pslverr", name, word, addr));
  if (window) begin
    force_transfer(REG_CMD, 1'b1, 32'(1 << CMD_SNAPSHOT), unused, error);
    force_expect(!error, $sformatf("%s: snapshot got pslverr", name));
  end
  force_transfer(addr, 1'b0, '0, value, error);
  force_expect(!error, $sformatf("%s: read of 0x%03h got pslverr", name, addr));
  force_transfer(REG_IRQ_STATUS, 1'b0, '0, status, error);

  force_expect(value == expected, $sformatf(
               "%s: wrote 0x%08h, reads 0x%08h, expected 0x%08h", name, word, value, expected));
  force_expect(count_after - count_before == int'(clamps), $sformatf(
               "%s: word 0x%08h moved %s by %0d, expected %0d",
               name,
               word,
               counter.name(),
               count_after - count_before,
               int'(clamps)
               ));
  force_expect(
      !status[IRQ_CNT_SAT] && irq === 1'b0, $sformatf(
      "%s: CNT_SAT %0b irq %b with the counter at %0d", name, status[IRQ_CNT_SAT], irq, count_after
      ));
  $display("force %-14s 0x%08h -> 0x%08h (expected 0x%08h), %s +%0d (expected +%0d)", name, word,
           value, expected, counter.name(), count_after - count_before, int'(clamps));
endtask

// Force table, filled first and run through one call site
string force_names[$];
logic [APB_ADDR_W-1:0] force_addrs[$];
logic [31:0] force_words[$];
logic [31:0] force_expected[$];
cnt_e force_counters[$];
bit force_windows[$];
bit force_clamps[$];

function automatic void force_add(input string name, input logic [APB_ADDR_W-1:0] addr,
                                  input logic [31:0] word, input logic [31:0] expected,
                                  input cnt_e counter, input bit window, input bit clamps);
  force_names.push_back(name);
  force_addrs.push_back(addr);
  force_words.push_back(word);
  force_expected.push_back(expected);
  force_counters.push_back(counter);
  force_windows.push_back(window);
  force_clamps.push_back(clamps);
endfunction

// Out of range at both ends, one word inside, and back to a resting value, which must not count
function automatic void force_add_loop(
    input string name, input logic [APB_ADDR_W-1:0] addr, input cnt_e counter, input bit window,
    input logic [31:0] high_word, input logic [31:0] high_end, input logic [31:0] low_word,
    input logic [31:0] low_end, input logic [31:0] in_range, input logic [31:0] rest);
  force_add(name, addr, high_word, high_end, counter, window, 1'b1);
  force_add(name, addr, 32'h7FFF_FFFF, high_end, counter, window, 1'b1);
  force_add(name, addr, low_word, low_end, counter, window, 1'b1);
  force_add(name, addr, 32'h8000_0000, low_end, counter, window, 1'b1);
  force_add(name, addr, in_range, in_range, counter, window, 1'b0);
  force_add(name, addr, rest, rest, counter, window, 1'b0);
endfunction

// One counter driven to 0xFFFF by clamped forces: CNT_SAT and irq at exactly that count
task automatic force_irq(input string name, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] word, input cnt_e counter);
  int count;
  logic [31:0] status;
  logic [31:0] unused;
  bit error;
  logic irq_before;

  force_counter(counter, count);
  while (count < 32'hFFFE) begin
    force_transfer(addr, 1'b1, word, unused, error);
    count++;
  end
  // Other counters (large slicer errors on the forced states) may have reached 0xFFFF meanwhile
  force_transfer(REG_CNT_CLEAR, 1'b1, 32'hFFF & ~(32'h1 << int'(counter)), unused, error);
  force_transfer(REG_IRQ_STATUS, 1'b1, 32'(1 << IRQ_CNT_SAT), unused, error);
  force_counter(counter, count);
  force_transfer(REG_IRQ_STATUS, 1'b0, '0, status, error);
  irq_before = irq;
  force_expect(count == 32'hFFFE, $sformatf(
               "%s: counter at %0d after the forces, expected 65534", name, count));
  force_expect(!status[IRQ_CNT_SAT] && irq_before === 1'b0, $sformatf(
               "%s: CNT_SAT %0b irq %b below 0xFFFF", name, status[IRQ_CNT_SAT], irq_before));

  force_transfer(addr, 1'b1, word, unused, error);
  force_counter(counter, count);
  force_transfer(REG_IRQ_STATUS, 1'b0, '0, status, error);
  force_expect(count == 32'hFFFF, $sformatf("%s: counter %0d after the last force", name, count));
  force_expect(status[IRQ_CNT_SAT] && irq === 1'b1, $sformatf(
               "%s: CNT_SAT %0b irq %b at 0xFFFF", name, status[IRQ_CNT_SAT], irq));

  force_transfer(addr, 1'b1, word, unused, error);
  force_counter(counter, count);
  force_expect(count == 32'hFFFF, $sformatf("%s: counter %0d past 0xFFFF", name, count));
  force_transfer(REG_IRQ_STATUS, 1'b1, 32'(1 << IRQ_CNT_SAT), unused, error);
  force_transfer(REG_IRQ_STATUS, 1'b0, '0, status, error);
  force_expect(!status[IRQ_CNT_SAT] && irq === 1'b0, $sformatf(
               "%s: CNT_SAT %0b irq %b after the clear", name, status[IRQ_CNT_SAT], irq));
  $display("force %s: CNT_SAT and irq at 0xFFFF checked", name);
endtask

// Outer decisions with a nonzero error on the bus while the FFE tracks
longint force_outer_errors = 0;
bit force_counting_outer = 1'b0;

always @(posedge clk) begin
  if (force_counting_outer && u_dut.err_bus.valid && u_dut.err_bus.decision != SYM_ZERO &&
      u_dut.err_bus.error != 0)
    force_outer_errors++;
end

// Updates that run into the range of an FFE tap: the sum is clamped, never wrapped, and counts.
// With both transmitters off an OFFSET of 100 ADC codes makes every X sample about -100 at unit gain, and
// a slicer wander correction of -1900 Z lifts the slicer input onto the +1 decision with a positive
// error. Every tap then steps up (sign-data LMS), so tap 0, forced to the top, must clamp on each update
// until the other taps have pulled the slicer input below the threshold.
localparam logic [31:0] ForceFfeNearTop = 32'h0070_0000;
localparam int ForceFfeOffset = 400;
localparam int ForceFfeWander = -1900;
localparam int ForceFfeUpdateShift = 10;
localparam int ForceFfeUpdateCycles = 256;

task automatic force_ffe_update_clamp();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] gear_word;
  logic [31:0] value;
  logic [31:0] unused;
  int count_before;
  int count_after;
  bit error;

  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, AGC_GAIN_INIT_DEF));
  apb_write(REG_OFFSET, 32'(ForceFfeOffset * 1024));
  apb_write(REG_BW, 32'(ForceFfeWander * 1024));
  apb_read(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), gear_word);
  apb_write(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), {
            gear_word[31:5], 5'(ForceFfeUpdateShift)});
  force_transfer(REG_FFE_COEF_BASE + 12'(4 * ForceFfeIndex), 1'b1, ForceMaxSigned24, unused, error);
  wait_cycles(32);
  apb_write(REG_CNT_CLEAR, 32'hFFF);
  force_counter(CNT_SAT_FFE, count_before);

  force_outer_errors = 0;
  force_counting_outer = 1'b1;
  modes[LOOP_FFE] = MODE_TRACK;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(ForceFfeUpdateCycles);
  modes[LOOP_FFE] = MODE_HOLD;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  force_counting_outer = 1'b0;
  wait_cycles(16);

  force_counter(CNT_SAT_FFE, count_after);
  force_transfer(REG_CMD, 1'b1, 32'(1 << CMD_SNAPSHOT), unused, error);
  force_transfer(REG_FFE_COEF_BASE + 12'(4 * ForceFfeIndex), 1'b0, '0, value, error);
  force_expect(count_after > count_before, $sformatf(
               "ffe_update_clamp: CNT_SAT_FFE moved by %0d in %0d update cycles at the top",
               count_after - count_before,
               ForceFfeUpdateCycles
               ));
  force_expect($signed(value) >= $signed(ForceFfeNearTop) && $signed(value) <= $signed(
               ForceMaxSigned24), $sformatf(
               "ffe_update_clamp: tap %0d reads 0x%08h after the updates, expected 0x%08h to 0x%08h",
               ForceFfeIndex,
               value,
               ForceFfeNearTop,
               ForceMaxSigned24
               ));
  $display(
      "force ffe_update_clamp: tap %0d at 0x%08h, CNT_SAT_FFE +%0d, %0d outer errors on the bus",
      ForceFfeIndex, value, count_after - count_before, force_outer_errors);

  // Back to a clean FFE for the next check
  for (int k = 0; k < FFE_TAPS; k++)
    force_transfer(REG_FFE_COEF_BASE + 12'(4 * k), 1'b1, '0, unused, error);
  apb_write(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), gear_word);
  apb_write(REG_OFFSET, '0);
  apb_write(REG_BW, '0);
  apb_write(REG_FORCE_AGC, force_agc_word(1'b0, AGC_GAIN_INIT_DEF));
endtask

// Updates on a zero regressor: with the AGC gain forced to 0 every X sample is 0, and a slicer wander
// correction of 600 Z puts the slicer input on an outer decision, so the error bus carries a nonzero
// error on every sample. sgn(0) is 0, so no FFE tap may move.
localparam int ForceZeroWander = 600;
localparam int ForceZeroShift = 8;
localparam int ForceZeroCycles = 256;

task automatic force_ffe_zero_regressor();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] gear_word;
  logic [31:0] value;
  logic [31:0] unused;
  int moved = 0;
  bit error;

  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 0));
  apb_write(REG_BW, 32'(ForceZeroWander * 1024));
  apb_read(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), gear_word);
  apb_write(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), {
            gear_word[31:5], 5'(ForceZeroShift)});
  wait_cycles(32);

  force_outer_errors = 0;
  force_counting_outer = 1'b1;
  modes[LOOP_FFE] = MODE_TRACK;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  wait_cycles(ForceZeroCycles);
  modes[LOOP_FFE] = MODE_HOLD;
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  force_counting_outer = 1'b0;
  wait_cycles(16);

  force_transfer(REG_CMD, 1'b1, 32'(1 << CMD_SNAPSHOT), unused, error);
  for (int k = 0; k < FFE_TAPS; k++) begin
    if (k == int'(FFE_MAIN_POS_DEF)) continue;
    force_transfer(REG_FFE_COEF_BASE + 12'(4 * k), 1'b0, '0, value, error);
    if (value != '0) begin
      if (moved++ == 0)
        force_expect(1'b0, $sformatf(
                     "ffe_zero_regressor: tap %0d moved to 0x%08h on X = 0", k, value));
    end
  end
  force_expect(force_outer_errors > ForceZeroCycles / 2, $sformatf(
               "ffe_zero_regressor: only %0d outer decisions with an error in %0d cycles",
               force_outer_errors,
               ForceZeroCycles
               ));
  $display("force ffe_zero_regressor: %0d taps moved, %0d outer errors on the bus", moved,
           force_outer_errors);

  apb_write(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * int'(SCHED_FFE)), gear_word);
  apb_write(REG_BW, '0);
  apb_write(REG_FORCE_AGC, force_agc_word(1'b0, 0));
endtask

task automatic test_force();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] unused;
  logic [31:0] word;
  bit error;
  int count_before;
  int count_after;
  int count;
  string irq_loop = "fe";
  logic [APB_ADDR_W-1:0] irq_addr;
  cnt_e irq_counter;

  void'($value$plusargs("irq_loop=%s", irq_loop));
  if (profile_path.len() == 0) fail("force needs +profile=");
  role_master = 1'b1;
  u_line.load_profile(profile_path);
  u_phy.free_run(1'b0, 1'b0);
  apply_reset();
  force_transfer(REG_EC_TAIL, 1'b1, ec_tail_word(u_line.hp_corner_hz), unused, error);
  force_expect(!error, "EC_TAIL write got pslverr");

  // Every loop held, so only the forces move a state
  foreach (modes[k]) modes[k] = MODE_HOLD;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CNT_SAT));
  wait_cycles(200);
  apb_write(REG_CNT_CLEAR, 32'hFFF);
  apb_write(REG_IRQ_STATUS, 32'h3F);

  // One counter all the way to 0xFFFF, then cleared for the table
  case (irq_loop)
    "ec": begin
      irq_addr = REG_EC_COEF_BASE;
      irq_counter = CNT_SAT_EC;
    end
    "ffe": begin
      irq_addr = REG_FFE_COEF_BASE;
      irq_counter = CNT_SAT_FFE;
    end
    "dfe": begin
      irq_addr = REG_DFE_COEF_BASE;
      irq_counter = CNT_SAT_DFE;
    end
    default: begin
      irq_addr = REG_OFFSET;
      irq_counter = CNT_SAT_FE;
    end
  endcase
  force_irq(irq_loop, irq_addr, 32'h7FFF_FFFF, irq_counter);
  apb_write(REG_CNT_CLEAR, 32'hFFF);

  // A gain of 16383 fits FORCE_AGC, and a word beyond the echo taps is refused
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 16383));
  wait_cycles(4);
  force_counter(CNT_SAT_FE, count_before);
  apb_write(REG_FORCE_AGC, force_agc_word(1'b0, 16383));
  force_transfer(REG_EC_COEF_BASE + 12'(4 * EC_TAPS), 1'b1, 32'h7FFF_FFFF, unused, error);
  force_counter(CNT_SAT_FE, count_after);
  force_expect(count_after == count_before, $sformatf(
               "FORCE_AGC.GAIN 16383 moved CNT_SAT_FE by %0d", count_after - count_before));
  force_expect(error, "EC_COEF[80] write completed without pslverr");

  // FORCE_PI walks and never clamps
  force_counter(CNT_SAT_TR, count_before);
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, 100));
  wait_cycles(150);
  apb_read(REG_PI_CODE, word);
  force_counter(CNT_SAT_TR, count_after);
  force_expect(word[PI_W-1:0] == 7'd100 && count_after == count_before, $sformatf(
               "FORCE_PI to 100: PI_CODE %0d, CNT_SAT_TR moved by %0d",
               word[PI_W-1:0],
               count_after - count_before
               ));
  apb_write(REG_FORCE_PI, force_pi_word(1'b0, 100));

  // Coefficient windows, then the front-end loop states read back live
  force_add_loop("ec_tap_0", REG_EC_COEF_BASE, CNT_SAT_EC, 1'b1, 32'h0080_0000, ForceMaxSigned24,
                 32'hFF7F_FFFF, ForceMinSigned24, 32'hFFF1_2345, '0);
  force_add_loop("ec_tap_79", REG_EC_COEF_BASE + 12'(4 * (EC_TAPS - 1)), CNT_SAT_EC, 1'b1,
                 32'h0100_0000, ForceMaxSigned24, 32'hFF00_0000, ForceMinSigned24, 32'h0054_3210,
                 '0);
  force_add_loop("ec_tail", REG_EC_COEF_BASE + 12'(4 * EC_TAIL_INDEX), CNT_SAT_EC, 1'b1,
                 32'h0080_0000, ForceMaxSigned24, 32'hFF7F_FFFF, ForceMinSigned24, 32'h0000_1000,
                 '0);
  force_add_loop("ffe_tap_0", REG_FFE_COEF_BASE + 12'(4 * ForceFfeIndex), CNT_SAT_FFE, 1'b1,
                 32'h0080_0000, ForceMaxSigned24, 32'hFF7F_FFFF, ForceMinSigned24, 32'hFFC0_0000,
                 '0);
  force_add_loop("dfe_tap_3", REG_DFE_COEF_BASE + 12'(4 * ForceDfeIndex), CNT_SAT_DFE, 1'b1,
                 32'h0008_0000, ForceMaxSigned20, 32'hFFF7_FFFF, ForceMinSigned20, 32'h0004_0000,
                 '0);
  force_add("agc_gain", REG_AGC_GAIN, 32'hFFFF_FFFF, 32'h0, CNT_SAT_FE, 1'b0, 1'b1);
  force_add("agc_gain", REG_AGC_GAIN, 32'h0000_4000, 32'h3FFF, CNT_SAT_FE, 1'b0, 1'b1);
  force_add("agc_gain", REG_AGC_GAIN, 32'h8000_0000, 32'h0, CNT_SAT_FE, 1'b0, 1'b1);
  force_add("agc_gain", REG_AGC_GAIN, 32'h0000_3FFF, 32'h3FFF, CNT_SAT_FE, 1'b0, 1'b0);
  force_add("agc_gain", REG_AGC_GAIN, 32'(AGC_GAIN_INIT_DEF), 32'(AGC_GAIN_INIT_DEF), CNT_SAT_FE,
            1'b0, 1'b0);
  force_add_loop("offset", REG_OFFSET, CNT_SAT_FE, 1'b0, 32'h0080_0000, ForceMaxSigned24,
                 32'hFF7F_FFFF, ForceMinSigned24, 32'h0012_3456, '0);
  force_add_loop("bw", REG_BW, CNT_SAT_FE, 1'b0, 32'h0080_0000, ForceMaxSigned24, 32'hFF7F_FFFF,
                 ForceMinSigned24, 32'hFFED_CBA9, '0);

  // Forces that change nothing: the anchored FFE main tap, and AGC_GAIN while FORCE_AGC holds
  // the gain
  force_add("ffe_main_tap", REG_FFE_COEF_BASE + 12'(4 * int'(FFE_MAIN_POS_DEF)), 32'h7FFF_FFFF,
            32'(FFE_MAIN_VALUE_DEF) << 8, CNT_SAT_FFE, 1'b1, 1'b0);
  force_add("agc_held", REG_AGC_GAIN, 32'hFFFF_FFFF, 32'd2048, CNT_SAT_FE, 1'b0, 1'b0);
  // BW_TRAIN goes last: the register bank's bound checker does not expect a force from it and
  // stops the simulation
  force_add_loop("bw_train", REG_BW_TRAIN, CNT_SAT_FE, 1'b0, 32'h0080_0000, ForceMaxSigned24,
                 32'hFF7F_FFFF, ForceMinSigned24, 32'h0000_0400, '0);

  foreach (force_names[i]) begin
    if (force_names[i] == "agc_held" || force_names[i] == "bw_train") begin
      apb_write(REG_FORCE_AGC, force_agc_word(force_names[i] == "agc_held", 2048));
      wait_cycles(4);
    end
    force_one(force_names[i], force_addrs[i], force_words[i], force_expected[i], force_counters[i],
              force_windows[i], force_clamps[i]);
  end

  force_expect(irq === 1'b0, "irq high after the table");
  force_counter(CNT_SAT_TR, count);
  force_expect(count == 0, $sformatf("CNT_SAT_TR at %0d", count));
  force_ffe_update_clamp();
  force_ffe_zero_regressor();

  $display("force: %0d checks, %0d failed", force_checks, force_failures.size());
  u_recorder.note("force_checks", $sformatf("%0d", force_checks));
  u_recorder.note("force_failures", $sformatf("%0d", force_failures.size()));
  if (force_failures.size() != 0) begin
    note_cover();
    u_recorder.write_summary();
    fail($sformatf("%0d of %0d force checks: %s", force_failures.size(), force_checks,
                   join_checks(force_failures)));
  end
endtask

// Back-to-back transfers in every order, each setup phase in the cycle after the previous access
task automatic test_apb_chain();
  logic [31:0] data;
  logic [31:0] last = '0;
  logic error;
  string order[4] = '{
      "write after read",
      "read after write",
      "write after write",
      "read after read"
  };
  bit first_write[4] = '{1'b0, 1'b1, 1'b1, 1'b0};
  bit second_write[4] = '{1'b1, 1'b0, 1'b1, 1'b0};

  apply_reset();
  wait_cycles(20);
  foreach (order[i]) begin
    apb.transfer(REG_IRQ_ENABLE, first_write[i], 32'(2 * i + 1), data, error);
    apb.back_to_back();
    apb.transfer(REG_IRQ_ENABLE, second_write[i], 32'(2 * i + 2), data, error);
    if (first_write[i]) last = 32'(2 * i + 1);
    force_expect(!error, $sformatf("%s: pslverr", order[i]));
    if (second_write[i]) last = 32'(2 * i + 2);
    else
      force_expect(data == last, $sformatf(
                   "%s: IRQ_ENABLE reads 0x%08h, expected 0x%08h", order[i], data, last));
    $display("apb_chain: %s checked", order[i]);
  end
  if (force_failures.size() != 0) fail(force_failures[0]);
endtask

// Register bank at the top level: expected values from the register specification

localparam logic [31:0] RegsCtrlManual = 32'((1 << CTRL_ENABLE) | (1 << CTRL_MANUAL));
localparam logic [31:0] RegsCtrlSoft = 32'((1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET));
localparam logic [31:0] RegsSnapValid = 32'h0001_0000;
localparam logic [31:0] RegsAgcCfgInit = 32'h0800_0064;
localparam logic [APB_ADDR_W-1:0] RegsTailGain = 12'h9FC;
localparam int RegsIllegalCounter = int'(CNT_ILLEGAL_TX);

typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] reset_value;
  logic [31:0] mask;
} regs_rw_t;

// Read-write registers other than CTRL and the gear tables
function automatic void regs_rw_table(ref regs_rw_t entries[$]);
  entries.delete();
  entries.push_back('{REG_IRQ_ENABLE, 32'h0000_0000, 32'h0000_003F});
  entries.push_back('{REG_FREEZE, 32'h0000_0000, 32'h0000_007F});
  entries.push_back('{REG_FORCE_PI, 32'h0000_0000, 32'h8000_007F});
  entries.push_back('{REG_FORCE_AGC, 32'h0000_0400, 32'h8000_3FFF});
  entries.push_back('{REG_MANUAL_MODE, 32'h0000_0000, 32'h0003_3FFF});
  entries.push_back('{REG_EC_CFG, 32'h0000_0002, 32'h0000_001F});
  entries.push_back('{REG_EC_LEAK, 32'h0100_0000, 32'hFFFF_001F});
  entries.push_back('{REG_FFE_CFG, 32'h0003_4000, 32'h000F_FFFF});
  entries.push_back('{REG_FFE_LEAK, 32'h0100_0000, 32'hFFFF_001F});
  entries.push_back('{REG_DFE_CFG, 32'h00C0_0200, 32'h1FFF_0FFF});
  entries.push_back('{REG_DFE_LEAK, 32'h0100_0000, 32'hFFFF_001F});
  entries.push_back('{REG_AGC_CFG, 32'h0400_0064, 32'h3FFF_01FF});
  entries.push_back('{REG_TR_CFG, 32'h0200_4103, 32'hFFFF_FF7F});
  entries.push_back('{REG_SEQ_TIMEOUT_ECHO, 32'd2500, 32'h0000_FFFF});
  entries.push_back('{REG_SEQ_TIMEOUT_ACQ, 32'd2500, 32'h0000_FFFF});
  entries.push_back('{REG_SEQ_TIMEOUT_QUALIFY, 32'd2500, 32'h0000_FFFF});
  entries.push_back('{REG_MSE_CFG, 32'd7, 32'h0000_000F});
  entries.push_back('{REG_DD_THRESH, 32'd20000, 32'h000F_FFFF});
  entries.push_back('{REG_QUAL_THRESH, 32'd1388, 32'h000F_FFFF});
  entries.push_back('{REG_QUAL_TIME, 32'd64, 32'h0000_FFFF});
  entries.push_back('{REG_LOSS_THRESH, 32'd8000, 32'h000F_FFFF});
  entries.push_back('{REG_LOSS_TIME, 32'd32, 32'h0000_FFFF});
  entries.push_back('{REG_LEVEL_MIN, 32'd128, 32'h0000_1FFF});
  entries.push_back('{REG_FAR_END_THRESH, 32'd400, 32'h000F_FFFF});
  entries.push_back('{REG_EC_TAIL, 32'h0000_0000, 32'h0001_1F0F});
endfunction

// Gear words by schedule, gear 0 to gear 3
function automatic logic [31:0] regs_gear_reset(input int schedule, input int gear_index);
  logic [31:0] words[NUM_SCHED][GEAR_COUNT] = '{
      '{32'h0040_0007, 32'h0080_0009, 32'h0100_000B, 32'h0000_000D},
      '{32'h0080_000B, 32'h0100_000B, 32'h0100_000B, 32'h0000_000B},
      '{32'h0080_0008, 32'h0100_0009, 32'h0100_0009, 32'h0000_0009},
      '{32'h0080_0008, 32'h0100_0008, 32'h0100_0008, 32'h0000_0008},
      '{32'h0040_0008, 32'h0080_0009, 32'h0100_000A, 32'h0000_000C},
      '{32'h0040_0003, 32'h0080_0003, 32'h0100_0004, 32'h0000_0004},
      '{32'h0080_000B, 32'h0100_000C, 32'h0100_000D, 32'h0000_000F},
      '{32'h0080_0D06, 32'h0100_1008, 32'h0100_140A, 32'h0000_180C}
  };
  return words[schedule][gear_index];
endfunction

function automatic logic [APB_ADDR_W-1:0] regs_gear_addr(input int schedule, input int gear_index);
  return REG_GEAR_BASE + APB_ADDR_W'(16 * schedule + 4 * gear_index);
endfunction

function automatic logic [APB_ADDR_W-1:0] regs_cnt_addr(input int index);
  return REG_CNT_BASE + APB_ADDR_W'(4 * index);
endfunction

// Access phases of the counter clear and of the interrupt W1C, by cycle
longint regs_cycle = 0;
longint regs_clear_access = -1;
longint regs_w1c_access = -1;
longint regs_enable_access = -1;

always @(posedge clk) begin
  if (psel && penable && pready && pwrite) begin
    if (paddr == REG_CNT_CLEAR) regs_clear_access = regs_cycle;
    if (paddr == REG_IRQ_STATUS) regs_w1c_access = regs_cycle;
    if (paddr == REG_IRQ_ENABLE) regs_enable_access = regs_cycle;
  end
  regs_cycle++;
end

task automatic regs_snapshot();
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
endtask

task automatic regs_expect_reset_values();
  regs_rw_t entries[$];

  apb_read_expect(REG_CTRL, 32'h0000_0001);
  apb_read_expect(REG_CMD, '0);
  apb_read_expect(REG_IRQ_STATUS, '0);
  apb_read_expect(REG_TRAIN_FAIL, '0);
  apb_read_expect(REG_STATUS, '0, 32'h0000_0010);
  apb_read_expect(REG_PI_CODE, '0);
  apb_read_expect(REG_FREQ, '0);
  apb_read_expect(REG_SNAP_STATUS, '0);
  apb_read_expect(REG_CNT_CLEAR, '0);
  regs_rw_table(entries);
  foreach (entries[i]) apb_read_expect(entries[i].addr, entries[i].reset_value);
  for (int s = 0; s < NUM_SCHED; s++)
    for (int g = 0; g < GEAR_COUNT; g++)
      apb_read_expect(regs_gear_addr(s, g), regs_gear_reset(s, g));
  for (int k = 0; k < NUM_CNT; k++) apb_read_expect(regs_cnt_addr(k), '0);

  // No snapshot yet, so the whole window reads 0
  for (int k = 0; k < EC_TAPS; k++) apb_read_expect(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), '0);
  for (int k = 0; k < FFE_TAPS; k++) apb_read_expect(REG_FFE_COEF_BASE + APB_ADDR_W'(4 * k), '0);
  for (int k = 0; k < DFE_TAPS; k++) apb_read_expect(REG_DFE_COEF_BASE + APB_ADDR_W'(4 * k), '0);
endtask

task automatic regs_read_write();
  regs_rw_t entries[$];
  logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
  logic [31:0] value;

  // Sequencer idle, so no pattern starts training
  apb_write(REG_CTRL, '0);
  apb_read_expect(REG_STATUS, 32'(SEQ_IDLE), 32'h0000_007F);

  regs_rw_table(entries);
  foreach (entries[i]) begin
    foreach (patterns[p]) begin
      value = patterns[p];
      // A forced code would walk pi_code, which this test leaves alone
      if (entries[i].addr == REG_FORCE_PI) value[31] = 1'b0;
      apb_write(entries[i].addr, value);
      apb_read_expect(entries[i].addr, value & entries[i].mask);
    end
    apb_write(entries[i].addr, entries[i].reset_value);
  end

  for (int s = 0; s < NUM_SCHED; s++)
    for (int g = 0; g < GEAR_COUNT; g++) begin
      foreach (patterns[p]) begin
        apb_write(regs_gear_addr(s, g), patterns[p]);
        apb_read_expect(regs_gear_addr(s, g), patterns[p] & 32'hFFFF_1F1F);
      end
      apb_write(regs_gear_addr(s, g), regs_gear_reset(s, g));
    end

  // CTRL without SOFT_RESET
  apb_write(REG_CTRL, 32'hFFFF_FFFD);
  apb_read_expect(REG_CTRL, RegsCtrlManual);
  apb_write(REG_CTRL, '0);
  apb_read_expect(REG_CTRL, '0);
endtask

task automatic regs_errors();
  logic [APB_ADDR_W-1:0] read_only[7] = '{
      REG_ID,
      REG_STATUS,
      REG_MSE,
      REG_LEVEL,
      REG_PI_CODE,
      REG_FREQ,
      REG_SNAP_STATUS
  };
  logic [APB_ADDR_W-1:0] unmapped[17] = '{
      12'h02C,
      12'h03C,
      12'h090,
      12'h0FC,
      12'h180,
      12'h1FC,
      12'h224,
      12'h2FC,
      12'h330,
      12'h378,
      12'h380,
      12'h7FC,
      REG_EC_COEF_BASE + 12'(4 * EC_TAPS),
      12'h9F8,
      REG_FFE_COEF_BASE + 12'(4 * FFE_TAPS),
      REG_DFE_COEF_BASE + 12'(4 * DFE_TAPS),
      12'hFFC
  };
  logic [31:0] old_value;
  logic [31:0] new_value;

  foreach (read_only[i]) begin
    apb_read(read_only[i], old_value);
    apb_write(read_only[i], ~old_value, 1'b1);
    apb_read(read_only[i], new_value);
    if ((read_only[i] == REG_ID || read_only[i] == REG_STATUS || read_only[i] == REG_SNAP_STATUS) &&
        new_value !== old_value)
      fail($sformatf(
           "write to read-only 0x%03h changed it from 0x%08h to 0x%08h",
           read_only[i],
           old_value,
           new_value
           ));
  end
  for (int k = 0; k < NUM_CNT; k++) apb_write(regs_cnt_addr(k), 32'hFFFF, 1'b1);

  // The BFM fails on nonzero prdata in an errored read
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], new_value, 1'b1);
    apb_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  apb_read_expect(REG_EC_CFG, 32'h0000_0002);

  // Write-only registers read as 0 without an error
  apb_read_expect(REG_CMD, '0);
  apb_read_expect(REG_CNT_CLEAR, '0);
endtask

task automatic regs_counter_clear();
  logic [APB_ADDR_W-1:0] counter = regs_cnt_addr(RegsIllegalCounter);
  longint saturate_access;
  logic [31:0] first;
  logic [31:0] second;

  // An illegal transmit code in every clock increments the counter in every clock
  u_phy.illegal_every = 1;
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(20);
  apb_read(counter, first);
  apb.back_to_back();
  apb_read(counter, second);
  if (first == 0 || second != first + 2)
    fail($sformatf("CNT_ILLEGAL_TX read %0d then %0d two clocks later", first, second));

  // The clear wins over the event of its own cycle, so one clock later it reads 1
  apb_write(REG_CNT_CLEAR, 32'(1 << RegsIllegalCounter));
  apb.back_to_back();
  apb_read_expect(counter, 32'd1);

  // With one event per clock the counter reaches 0xFFFF at the edge that ends cycle
  // clear + 0xFFFF, which sets CNT_SAT. A write of 1 to CNT_SAT whose access phase ends at that
  // same edge loses against the event.
  saturate_access = regs_clear_access + 32'hFFFF;
  while (regs_cycle < saturate_access - 2) @(negedge clk);
  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_CNT_SAT));
  wait_cycles(1);
  if (regs_w1c_access != saturate_access)
    fail($sformatf("W1C access phase in cycle %0d, wanted %0d", regs_w1c_access, saturate_access));
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_CNT_SAT), 32'(1 << IRQ_CNT_SAT));

  // Saturation at 0xFFFF sets CNT_SAT once
  wait_cycles(100);
  apb_read_expect(counter, 32'h0000_FFFF);
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_CNT_SAT), 32'(1 << IRQ_CNT_SAT));
  @(negedge clk);
  if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CNT_SAT));
  @(negedge clk);
  if (irq !== 1'b1) fail("irq low with CNT_SAT set and enabled");

  // W1C: writing 0 leaves the bit, writing 1 clears it, and no new event arrives at 0xFFFF
  apb_write(REG_IRQ_STATUS, '0);
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_CNT_SAT), 32'(1 << IRQ_CNT_SAT));
  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_CNT_SAT));
  @(negedge clk);
  if (irq !== 1'b0) fail("irq high after CNT_SAT was cleared");
  wait_cycles(10);
  apb_read_expect(REG_IRQ_STATUS, '0, 32'(1 << IRQ_CNT_SAT));
  apb_read_expect(counter, 32'h0000_FFFF);
  apb_write(REG_IRQ_ENABLE, '0);

  // No event, no count
  u_phy.illegal_every = 0;
  u_phy.free_run(1'b0, 1'b0);
  apb_write(REG_CNT_CLEAR, 32'hFFFF_FFFF);
  wait_cycles(10);
  apb_read(counter, first);
  wait_cycles(10);
  apb_read_expect(counter, first);
  if (first > 4) fail($sformatf("CNT_ILLEGAL_TX %0d with no illegal code after the clear", first));
  apb_write(REG_TRAIN_FAIL, 32'h1F);
  apb_read_expect(REG_TRAIN_FAIL, '0);
endtask

task automatic regs_snapshot_window();
  logic [31:0] status;
  logic [31:0] shadow_echo;
  logic [31:0] shadow_dfe;

  apb_read_expect(REG_SNAP_STATUS, '0);
  regs_snapshot();
  apb.back_to_back();
  apb_read_expect(REG_SNAP_STATUS, RegsSnapValid | 32'd1);
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE), 32'(1 << IRQ_SNAP_DONE));
  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE));
  apb_read_expect(REG_IRQ_STATUS, '0, 32'(1 << IRQ_SNAP_DONE));
  regs_snapshot();
  regs_snapshot();
  apb_read_expect(REG_SNAP_STATUS, RegsSnapValid | 32'd3);

  // The anchored main tap reads as its full accumulator
  apb_read_expect(REG_FFE_COEF_BASE + APB_ADDR_W'(4 * FFE_MAIN_POS_DEF),
                  32'(FFE_MAIN_VALUE_DEF) << (FFE_ACC_W - FFE_COEF_W));

  // A force goes to the live tap, the shadow keeps the earlier snapshot
  apb_read(REG_EC_COEF_BASE + 12'd20, shadow_echo);
  apb_read(REG_DFE_COEF_BASE, shadow_dfe);
  apb_write(REG_EC_COEF_BASE + 12'd20, 32'h0012_3456);
  apb_write(REG_EC_COEF_BASE + 12'd24, 32'h0080_0000);
  apb_write(REG_EC_COEF_BASE + 12'(4 * (EC_TAPS - 1)), 32'hABCD_EF01);
  apb_write(REG_FFE_COEF_BASE + 12'd4, 32'h00FF_FF00);
  apb_write(REG_DFE_COEF_BASE, 32'h000F_FFFF);
  apb_write(REG_DFE_COEF_BASE + 12'(4 * (DFE_TAPS - 1)), 32'hFFF8_0000);
  apb_read_expect(REG_EC_COEF_BASE + 12'd20, shadow_echo);
  apb_read_expect(REG_DFE_COEF_BASE, shadow_dfe);

  // A force reads the word as signed and saturates it to the accumulator, readback sign-extends
  regs_snapshot();
  apb_read_expect(REG_EC_COEF_BASE + 12'd20, 32'h0012_3456);
  apb_read_expect(REG_EC_COEF_BASE + 12'd24, 32'h007F_FFFF);
  apb_read_expect(REG_EC_COEF_BASE + 12'(4 * (EC_TAPS - 1)), 32'hFF80_0000);
  apb_read_expect(REG_FFE_COEF_BASE + 12'd4, 32'h007F_FFFF);
  apb_read_expect(REG_DFE_COEF_BASE, 32'h0007_FFFF);
  apb_read_expect(REG_DFE_COEF_BASE + 12'(4 * (DFE_TAPS - 1)), 32'hFFF8_0000);
  apb_read(REG_SNAP_STATUS, status);
  if (status !== (RegsSnapValid | 32'd4))
    fail($sformatf("SNAP_STATUS 0x%08h after four snapshots", status));

  // Clean up the taps for the next steps
  for (int k = 0; k < EC_TAPS; k++) apb_write(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), '0);
  apb_write(REG_FFE_COEF_BASE + 12'd4, '0);
  apb_write(REG_DFE_COEF_BASE, '0);
  apb_write(REG_DFE_COEF_BASE + 12'(4 * (DFE_TAPS - 1)), '0);
endtask

task automatic regs_readback_during_adaptation();
  logic [31:0] first_pass[EC_TAPS];
  logic [31:0] word;
  logic [31:0] sequence_before;
  logic [31:0] sequence_after;
  loop_mode_e modes[NUM_LOOPS];
  int changed = 0;

  // Echo canceller training on a zero input with nonzero taps, so every tap keeps moving
  foreach (modes[k]) modes[k] = MODE_HOLD;
  modes[LOOP_EC] = MODE_TRAIN;
  u_phy.free_run(1'b1, 1'b0);
  apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  for (int k = 0; k < EC_TAPS; k++) apb_write(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), 32'h0004_0000);
  apb_write(REG_CTRL, RegsCtrlManual);
  wait_cycles(200);

  regs_snapshot();
  apb_read(REG_SNAP_STATUS, sequence_before);
  for (int k = 0; k < EC_TAPS; k++) apb_read(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), first_pass[k]);
  for (int k = 0; k < EC_TAPS; k++)
    apb_read_expect(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), first_pass[k]);
  apb_read(REG_SNAP_STATUS, sequence_after);
  if (sequence_after !== sequence_before) fail("SNAP_STATUS changed with no snapshot request");

  regs_snapshot();
  apb_read_expect(REG_SNAP_STATUS, sequence_before + 1);
  for (int k = 0; k < EC_TAPS; k++) begin
    apb_read(REG_EC_COEF_BASE + APB_ADDR_W'(4 * k), word);
    if (word !== first_pass[k]) changed++;
  end
  if (changed == 0) fail("no echo tap moved between two snapshots taken during adaptation");

  apb_write(REG_CTRL, '0);
  apb_write(REG_MANUAL_MODE, '0);
  u_phy.free_run(1'b0, 1'b0);
endtask

task automatic regs_soft_reset();
  logic [APB_ADDR_W-1:0] refused_reads[13] = '{
      REG_EC_COEF_BASE,
      REG_EC_COEF_BASE + 12'(4 * (EC_TAPS - 1)),
      RegsTailGain,
      REG_FFE_COEF_BASE,
      REG_DFE_COEF_BASE + 12'(4 * (DFE_TAPS - 1)),
      REG_AGC_GAIN,
      REG_OFFSET,
      REG_BW,
      REG_BW_TRAIN,
      REG_STATUS,
      REG_MSE,
      REG_LEVEL,
      REG_FREQ
  };
  logic [APB_ADDR_W-1:0] refused_writes[11] = '{
      REG_EC_COEF_BASE,
      RegsTailGain,
      REG_FFE_COEF_BASE,
      REG_DFE_COEF_BASE + 12'(4 * 3),
      REG_AGC_GAIN,
      REG_OFFSET,
      REG_BW,
      REG_BW_TRAIN,
      REG_CMD,
      REG_CMD,
      REG_CMD
  };
  // Out-of-range words would raise sat_event if a refused force were applied
  logic [31:0] refused_data[11] = '{
      32'h0000_1000,
      32'h0000_1000,
      32'h0000_1000,
      32'h0008_0000,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h0000_0010,
      32'h8000_0000,
      32'(1 << CMD_SNAPSHOT),
      32'(1 << CMD_RETRAIN),
      32'((1 << CMD_RETRAIN) | (1 << CMD_SNAPSHOT))
  };
  logic [APB_ADDR_W-1:0] counter = regs_cnt_addr(RegsIllegalCounter);
  logic [31:0] counts[NUM_CNT];
  logic [31:0] sequence_before;
  logic [31:0] count_before;
  logic [31:0] data;

  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE));
  apb_read(REG_SNAP_STATUS, sequence_before);

  // An illegal code in every clock. The read sees the codes up to two cycles before its access
  // phase and the setting write's access phase A follows two cycles after the read's. The codes up to
  // A add four, the last one reaching the bank in the first cycle of soft reset, and the codes from
  // the first cycle of soft reset on add nothing.
  u_phy.illegal_every = 1;
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(4);
  apb_read(counter, count_before);
  apb.back_to_back();
  apb_write(REG_CTRL, RegsCtrlSoft);

  // First cycle of soft reset: the units are already in reset
  apb.back_to_back();
  apb_read(REG_EC_COEF_BASE, data, 1'b1);
  for (int k = 0; k < NUM_CNT; k++) apb_read(regs_cnt_addr(k), counts[k]);
  if (counts[RegsIllegalCounter] !== count_before + 4)
    fail($sformatf(
         "CNT_ILLEGAL_TX %0d in soft reset, expected %0d (codes up to the access phase of the write)",
         counts[RegsIllegalCounter],
         count_before + 4
         ));

  // Accesses that need a unit
  foreach (refused_reads[i]) begin
    apb_read(refused_reads[i], data, 1'b1);
    if (data !== '0) fail($sformatf("refused read of 0x%03h returned 0x%08h", refused_reads[i], data));
  end
  foreach (refused_writes[i]) apb_write(refused_writes[i], refused_data[i], 1'b1);

  // Accesses the bank serves itself
  apb_write(REG_CMD, '0);
  apb_read_expect(REG_CMD, '0);
  apb_read_expect(REG_PI_CODE, 32'(pi_code));
  apb_read_expect(REG_ID, ID_VALUE);
  apb_read_expect(REG_CTRL, RegsCtrlSoft);
  apb_write(REG_MSE_CFG, 32'd5);
  apb_read_expect(REG_MSE_CFG, 32'd5);
  apb_write(REG_MSE_CFG, 32'd7);
  apb_read_expect(REG_CNT_CLEAR, '0);

  // No snapshot, retrain, force or count, and VALID reads 0
  wait_cycles(8);
  apb_read_expect(REG_SNAP_STATUS, sequence_before & 32'h0000_FFFF);
  apb_read_expect(REG_IRQ_STATUS, '0, 32'(1 << IRQ_SNAP_DONE));
  for (int k = 0; k < NUM_CNT; k++) apb_read_expect(regs_cnt_addr(k), counts[k]);
  if (rx_valid !== 1'b0 || link_ok !== 1'b0) fail("rx_valid or link_ok high in soft reset");

  u_phy.illegal_every = 0;
  u_phy.free_run(1'b0, 1'b0);
endtask

// Leaves rst_n or the soft reset so that the next transfer has its setup phase in the first cycle.
// The soft reset is cleared with ENABLE set, as rst_n leaves CTRL.
task automatic regs_leave_reset(input bit soft_reset);
  if (soft_reset) begin
    apb_write(REG_CTRL, RegsCtrlSoft);
    wait_cycles(4);
    apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  end else begin
    apply_reset(4);
  end
  apb.back_to_back();
  cover_apb_first_cycle++;
endtask

// Requests in the first cycle after a reset. On the quiet line the sequencer stays in SEQ_WAIT from
// the second cycle, with every loop held.
task automatic regs_first_cycle(input bit soft_reset);
  logic [APB_ADDR_W-1:0] forced = REG_EC_COEF_BASE + 12'(4 * 7);
  logic [APB_ADDR_W-1:0] main_tap = REG_FFE_COEF_BASE + 12'(4 * FFE_MAIN_POS_DEF);
  logic [APB_ADDR_W-1:0] retrain_counter = regs_cnt_addr(int'(CNT_RETRAIN));
  logic [31:0] status_wait;
  logic [31:0] sequence_before;
  logic [31:0] retrains;

  status_wait = 32'(SEQ_WAIT) | 32'(1 << STATUS_RETRAIN_BUSY) |
      (32'(role_master) << STATUS_ROLE_MASTER);

  // A gain init other than 1.0 tells the first cycle from the later ones
  if (soft_reset) apb_write(REG_AGC_CFG, RegsAgcCfgInit);

  regs_leave_reset(soft_reset);
  apb_read_expect(REG_STATUS, status_wait);

  regs_leave_reset(soft_reset);
  apb_read_expect(REG_AGC_GAIN, 32'd1024);
  apb.back_to_back();
  apb_read_expect(REG_AGC_GAIN, soft_reset ? 32'd2048 : 32'd1024);

  // Force
  regs_leave_reset(soft_reset);
  apb_write(forced, 32'h0000_1234);
  apb_read_expect(forced, '0);
  regs_snapshot();
  apb_read_expect(forced, 32'h0000_1234);

  // Snapshot: the reset has cleared the tap forced before it
  apb_write(forced, 32'h0000_0777);
  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE));
  apb_read(REG_SNAP_STATUS, sequence_before);
  regs_leave_reset(soft_reset);
  regs_snapshot();
  apb_read_expect(REG_SNAP_STATUS,
                  RegsSnapValid | (soft_reset ? (sequence_before + 1) & 32'h0000_FFFF : 32'd1));
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE), 32'(1 << IRQ_SNAP_DONE));
  apb_read_expect(forced, '0);
  apb_read_expect(main_tap, 32'(FFE_MAIN_VALUE_DEF) << (FFE_ACC_W - FFE_COEF_W));

  // Retrain: one retrain from SEQ_WAIT, counted once
  apb_read(retrain_counter, retrains);
  regs_leave_reset(soft_reset);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  apb_read_expect(retrain_counter, soft_reset ? retrains + 1 : 32'd1);
  apb_read_expect(REG_STATUS, status_wait);

  if (soft_reset) apb_write(REG_AGC_CFG, 32'h0400_0064);
endtask

// A force whose setup phase is the first cycle after a reset has its access phase in the first
// SEQ_WAIT cycle, where the start of training restarts every loop. The DFE force wins over that
// restart, and the FFE and offset restarts win over theirs, which then count nothing.
task automatic regs_first_cycle_restart(input bit soft_reset);
  logic [APB_ADDR_W-1:0] dfe_tap = REG_DFE_COEF_BASE + 12'(4 * 3);
  logic [APB_ADDR_W-1:0] ffe_tap = REG_FFE_COEF_BASE;
  logic [31:0] dfe_count;
  logic [31:0] ffe_count;
  logic [31:0] fe_count;
  string which = soft_reset ? "soft reset" : "rst_n";

  apb_read(regs_cnt_addr(int'(CNT_SAT_DFE)), dfe_count);
  regs_leave_reset(soft_reset);
  apb_write(dfe_tap, 32'h7FFF_FFFF);
  wait_cycles(4);
  regs_snapshot();
  apb_read_expect(dfe_tap, 32'h0007_FFFF);
  if (!soft_reset) dfe_count = '0;
  apb_read_expect(regs_cnt_addr(int'(CNT_SAT_DFE)), dfe_count + 1);

  apb_read(regs_cnt_addr(int'(CNT_SAT_FFE)), ffe_count);
  regs_leave_reset(soft_reset);
  apb_write(ffe_tap, 32'h7FFF_FFFF);
  wait_cycles(4);
  regs_snapshot();
  apb_read_expect(ffe_tap, '0);
  if (!soft_reset) ffe_count = '0;
  apb_read_expect(regs_cnt_addr(int'(CNT_SAT_FFE)), ffe_count);

  apb_read(regs_cnt_addr(int'(CNT_SAT_FE)), fe_count);
  regs_leave_reset(soft_reset);
  apb_write(REG_OFFSET, 32'h7FFF_FFFF);
  wait_cycles(4);
  apb_read_expect(REG_OFFSET, '0);
  if (!soft_reset) fe_count = '0;
  apb_read_expect(regs_cnt_addr(int'(CNT_SAT_FE)), fe_count);
  $display("regs: first-cycle forces against the restart after %s checked", which);
endtask

// CMD with RETRAIN and SNAPSHOT in SEQ_WAIT: both act, the shadow holds the coefficients from before
// the restart, and the retrain keeps the echo taps and the forced AGC gain
task automatic regs_retrain_with_snapshot();
  logic [APB_ADDR_W-1:0] echo_tap = REG_EC_COEF_BASE + 12'(4 * 3);
  logic [APB_ADDR_W-1:0] ffe_tap = REG_FFE_COEF_BASE + 12'(4 * 1);
  logic [APB_ADDR_W-1:0] dfe_tap = REG_DFE_COEF_BASE + 12'(4 * 2);
  logic [31:0] status_wait;
  logic [31:0] sequence_before;
  logic [31:0] retrains;

  status_wait = 32'(SEQ_WAIT) | 32'(1 << STATUS_RETRAIN_BUSY) |
      (32'(role_master) << STATUS_ROLE_MASTER);
  apb_read_expect(REG_STATUS, status_wait);
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 1500));
  apb_write(echo_tap, 32'h0000_1111);
  apb_write(ffe_tap, 32'h0000_2222);
  apb_write(dfe_tap, 32'h0000_3333);
  apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE));
  apb_read(REG_SNAP_STATUS, sequence_before);
  apb_read(regs_cnt_addr(int'(CNT_RETRAIN)), retrains);

  apb_write(REG_CMD, 32'((1 << CMD_RETRAIN) | (1 << CMD_SNAPSHOT)));
  apb_read_expect(REG_SNAP_STATUS, RegsSnapValid | ((sequence_before + 1) & 32'h0000_FFFF));
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE), 32'(1 << IRQ_SNAP_DONE));
  apb_read_expect(echo_tap, 32'h0000_1111);
  apb_read_expect(ffe_tap, 32'h0000_2222);
  apb_read_expect(dfe_tap, 32'h0000_3333);
  apb_read_expect(regs_cnt_addr(int'(CNT_RETRAIN)), retrains + 1);
  apb_read_expect(REG_STATUS, status_wait);
  apb_read_expect(REG_AGC_GAIN, 32'd1500);

  // The restart of the retrain, seen in the next snapshot
  regs_snapshot();
  apb_read_expect(echo_tap, 32'h0000_1111);
  apb_read_expect(ffe_tap, '0);
  apb_read_expect(dfe_tap, '0);
  apb_write(REG_FORCE_AGC, 32'h0000_0400);
  apb_write(echo_tap, '0);
endtask

// CMD.RETRAIN in SEQ_IDLE and SEQ_MANUAL does nothing, and neither start from there is a retrain
task automatic regs_retrain_ignored();
  logic [31:0] retrains;

  // A disable in SEQ_WAIT moves at the edge that ends the cycle after the write, so a read whose
  // setup phase is that cycle already sees SEQ_IDLE
  apb_read(regs_cnt_addr(int'(CNT_RETRAIN)), retrains);
  apb_read_expect(REG_STATUS, 32'(SEQ_WAIT), 32'h0000_000F);
  apb_write(REG_CTRL, '0);
  apb.back_to_back();
  apb_read_expect(REG_STATUS, 32'(SEQ_IDLE), 32'h0000_007F);
  wait_cycles(4);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  apb_read_expect(REG_STATUS, 32'(SEQ_IDLE), 32'h0000_007F);
  apb_write(REG_CTRL, RegsCtrlManual);
  wait_cycles(4);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN));
  wait_cycles(4);
  apb_read_expect(REG_STATUS, 32'(SEQ_MANUAL), 32'h0000_005F);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  wait_cycles(4);
  apb_read_expect(REG_STATUS, 32'(SEQ_WAIT), 32'h0000_001F);
  apb_read_expect(regs_cnt_addr(int'(CNT_RETRAIN)), retrains);
endtask

// Soft reset keeps every register of the bank. The clearing write leaves ENABLE low, so the read
// in the first cycle after it shows SEQ_IDLE.
localparam logic [31:0] RegsKeepPattern = 32'hA5A5_A5A5;

// The pattern in the writable bits, with FORCE_PI.ENABLE kept low so pi_code is not forced
function automatic logic [31:0] regs_keep_value(regs_rw_t entry);
  logic [31:0] value = RegsKeepPattern & entry.mask;
  if (entry.addr == REG_FORCE_PI) value[31] = 1'b0;
  return value;
endfunction

task automatic regs_soft_reset_keeps();
  regs_rw_t entries[$];

  regs_rw_table(entries);
  apb_write(REG_CTRL, '0);
  foreach (entries[i]) apb_write(entries[i].addr, regs_keep_value(entries[i]));
  for (int s = 0; s < NUM_SCHED; s++)
    for (int g = 0; g < GEAR_COUNT; g++)
      apb_write(regs_gear_addr(s, g), ~RegsKeepPattern & 32'hFFFF_1F1F);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  regs_snapshot();

  apb_write(REG_CTRL, RegsCtrlSoft);
  wait_cycles(4);
  apb_write(REG_CTRL, '0);
  apb.back_to_back();
  apb_read_expect(REG_STATUS, 32'(SEQ_IDLE));
  cover_apb_first_cycle++;

  foreach (entries[i]) apb_read_expect(entries[i].addr, regs_keep_value(entries[i]));
  for (int s = 0; s < NUM_SCHED; s++)
    for (int g = 0; g < GEAR_COUNT; g++)
      apb_read_expect(regs_gear_addr(s, g), ~RegsKeepPattern & 32'hFFFF_1F1F);
  apb_read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_SNAP_DONE), 32'(1 << IRQ_SNAP_DONE));
  apb_read_expect(REG_CTRL, '0);

  // Back to the reset values
  foreach (entries[i]) apb_write(entries[i].addr, entries[i].reset_value);
  for (int s = 0; s < NUM_SCHED; s++)
    for (int g = 0; g < GEAR_COUNT; g++) apb_write(regs_gear_addr(s, g), regs_gear_reset(s, g));
  apb_write(REG_IRQ_STATUS, 32'h3F);
  apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
endtask

// The AGC gain is 1.0 in the first cycle after a soft reset even while FORCE_AGC is set, and the
// forced gain from the second cycle on
task automatic regs_first_cycle_forced_gain();
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, 1500));
  regs_leave_reset(1'b1);
  apb_read_expect(REG_AGC_GAIN, 32'd1024);
  apb.back_to_back();
  apb_read_expect(REG_AGC_GAIN, 32'd1500);
  apb_write(REG_FORCE_AGC, 32'h0000_0400);
endtask

// Illegal transmit codes in every clock across each reset. A read sees the codes up to two cycles
// before its access phase, so the read whose setup phase is the first cycle sees nothing of the
// codes sent in reset, and the read right after it adds the codes of the first two cycles.
task automatic regs_reset_counts(input bit soft_reset);
  logic [APB_ADDR_W-1:0] counter = regs_cnt_addr(RegsIllegalCounter);
  logic [31:0] held = '0;

  u_phy.illegal_every = 1;
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(4);
  if (soft_reset) begin
    apb_write(REG_CTRL, RegsCtrlSoft);
    wait_cycles(4);
    apb_read(counter, held);
    wait_cycles(4);
    apb_write(REG_CTRL, 32'(1 << CTRL_ENABLE));
  end else begin
    apply_reset(4);
  end
  apb.back_to_back();
  apb_read_expect(counter, held);
  apb.back_to_back();
  apb_read_expect(counter, held + 2);
  cover_apb_first_cycle++;

  u_phy.illegal_every = 0;
  u_phy.free_run(1'b0, 1'b0);
endtask

// An IRQ_ENABLE write whose access phase ends at the edge that sets CNT_SAT: irq is high from the
// next cycle
task automatic regs_enable_meets_event();
  longint saturate_access;
  logic irq_after[3];

  apb_write(REG_IRQ_ENABLE, '0);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  u_phy.illegal_every = 1;
  u_phy.free_run(1'b1, 1'b0);
  wait_cycles(20);
  apb_write(REG_CNT_CLEAR, 32'(1 << RegsIllegalCounter));
  wait_cycles(1);
  saturate_access = regs_clear_access + 32'hFFFF;
  while (regs_cycle < saturate_access - 2) @(negedge clk);
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CNT_SAT));
  for (int c = 0; c < 3; c++) begin
    @(negedge clk);
    irq_after[c] = irq;
  end
  if (regs_enable_access != saturate_access)
    fail($sformatf(
         "IRQ_ENABLE access phase in cycle %0d, wanted %0d", regs_enable_access, saturate_access));
  if (irq_after[0] !== 1'b1)
    fail($sformatf(
         "irq %b %b %b in the three cycles after an IRQ_ENABLE write that met CNT_SAT, expected high",
         irq_after[0],
         irq_after[1],
         irq_after[2]
         ));

  apb_write(REG_IRQ_ENABLE, '0);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  u_phy.illegal_every = 0;
  u_phy.free_run(1'b0, 1'b0);
  apb_write(REG_CNT_CLEAR, 32'hFFF);
endtask

// Checks of the meetings below: every mismatch is reported, and the test fails at its end
int regs_meeting_misses = 0;

task automatic regs_meeting_expect(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                                   input string what, input logic [31:0] mask = '1);
  logic [31:0] word;
  apb_read(address, word);
  if (((word ^ expected) & mask) != 0) begin
    regs_meeting_misses++;
    $display("regs: MISS %s: 0x%03h reads 0x%08h, expected 0x%08h", what, address, word, expected);
  end
endtask

// Training started by a CTRL write in SEQ_IDLE or SEQ_MANUAL with access phase A. The sequencer
// leaves at the edge that ends A + 1, and the first SEQ_WAIT cycle A + 2 restarts the loops as a
// retrain does. A force in A + 2 meets that restart, one in A + 3 comes after it.
localparam logic [31:0] RegsCtrlEnable = 32'(1 << CTRL_ENABLE);
localparam logic [31:0] RegsProbeWord = 32'h0000_4444;
localparam logic [31:0] RegsFrontEndWord = 32'h0000_0100;
localparam logic [31:0] RegsAgcWord = 32'd2000;

longint regs_ctrl_access = -1;
longint regs_write_access = -1;

always @(posedge clk) begin
  if (psel && penable && pready && pwrite) begin
    if (paddr == REG_CTRL) regs_ctrl_access = regs_cycle;
    regs_write_access = regs_cycle;
  end
end

// Writes ctrl_to after ctrl_from and a force of address, whose access phase lands gap cycles after
// that of the CTRL write
task automatic regs_force_after_ctrl(input logic [31:0] ctrl_from, input logic [31:0] ctrl_to,
                                     input logic [APB_ADDR_W-1:0] address, input int gap);
  apb_write(REG_CTRL, ctrl_from);
  wait_cycles(4);
  apb_write(REG_CTRL, ctrl_to);
  if (gap == 2) apb.back_to_back();
  apb_write(address, RegsProbeWord);
  wait_cycles(4);
  if (regs_write_access - regs_ctrl_access != longint'(gap))
    fail($sformatf("force 0x%03h landed %0d cycles after the CTRL write, wanted %0d", address,
                   regs_write_access - regs_ctrl_access, gap));
  regs_snapshot();
endtask

// Loop states forced before a start or a manual entry
task automatic regs_force_loop_states(input bit with_offset);
  apb_write(REG_EC_COEF_BASE + 12'(4 * 3), 32'h0000_1111);
  apb_write(REG_FFE_COEF_BASE + 12'(4 * 1), 32'h0000_2222);
  apb_write(REG_DFE_COEF_BASE + 12'(4 * 2), 32'h0000_3333);
  apb_write(REG_AGC_GAIN, RegsAgcWord);
  apb_write(REG_BW, RegsFrontEndWord);
  apb_write(REG_BW_TRAIN, RegsFrontEndWord);
  if (with_offset) apb_write(REG_OFFSET, RegsFrontEndWord);
endtask

// Reads them back after a snapshot, as kept or as restarted. The echo tap is kept either way.
task automatic regs_expect_loop_states(input bit kept, input bit with_offset, input string when);
  regs_meeting_expect(REG_EC_COEF_BASE + 12'(4 * 3), 32'h0000_1111, {when, ", echo tap"});
  regs_meeting_expect(REG_FFE_COEF_BASE + 12'(4 * 1), kept ? 32'h0000_2222 : '0, {when, ", FFE tap"});
  regs_meeting_expect(REG_DFE_COEF_BASE + 12'(4 * 2), kept ? 32'h0000_3333 : '0, {when, ", DFE tap"});
  regs_meeting_expect(REG_AGC_GAIN, kept ? RegsAgcWord : 32'(AGC_GAIN_INIT_DEF), {when, ", AGC gain"});
  regs_meeting_expect(REG_BW, kept ? RegsFrontEndWord : '0, {when, ", BW"});
  regs_meeting_expect(REG_BW_TRAIN, kept ? RegsFrontEndWord : '0, {when, ", BW_TRAIN"});
  if (with_offset) regs_meeting_expect(REG_OFFSET, kept ? RegsFrontEndWord : '0, {when, ", OFFSET"});
endtask

task automatic regs_clear_loop_states();
  apb_write(REG_EC_COEF_BASE + 12'(4 * 3), '0);
  apb_write(REG_FFE_COEF_BASE + 12'(4 * 1), '0);
  apb_write(REG_DFE_COEF_BASE + 12'(4 * 2), '0);
  apb_write(REG_FFE_COEF_BASE, '0);
  apb_write(REG_DFE_COEF_BASE + 12'(4 * 4), '0);
  apb_write(REG_AGC_GAIN, 32'(AGC_GAIN_INIT_DEF));
  apb_write(REG_BW, '0);
  apb_write(REG_BW_TRAIN, '0);
  apb_write(REG_OFFSET, '0);
endtask

task automatic regs_start_restart(input bit from_manual);
  logic [31:0] source = from_manual ? RegsCtrlManual : '0;
  logic [APB_ADDR_W-1:0] ffe_tap = REG_FFE_COEF_BASE;
  logic [APB_ADDR_W-1:0] dfe_tap = REG_DFE_COEF_BASE + 12'(4 * 4);
  logic [31:0] retrains;
  string which = from_manual ? "SEQ_MANUAL" : "SEQ_IDLE";

  apb_read(regs_cnt_addr(int'(CNT_RETRAIN)), retrains);

  // The loops restart in A + 2: the FFE force there is lost, the DFE force wins
  apb_write(REG_CTRL, source);
  wait_cycles(4);
  regs_force_loop_states(1'b1);
  regs_force_after_ctrl(source, RegsCtrlEnable, ffe_tap, 2);
  regs_meeting_expect(ffe_tap, '0, {"FFE force in A + 2 of a start from ", which});
  regs_expect_loop_states(1'b0, 1'b1, {"start from ", which});

  regs_force_after_ctrl(source, RegsCtrlEnable, dfe_tap, 2);
  regs_meeting_expect(dfe_tap, RegsProbeWord, {"DFE force in A + 2 of a start from ", which});

  // One cycle later the restart is over
  regs_force_after_ctrl(source, RegsCtrlEnable, ffe_tap, 3);
  regs_meeting_expect(ffe_tap, RegsProbeWord, {"FFE force in A + 3 of a start from ", which});
  regs_meeting_expect(REG_STATUS, 32'(SEQ_WAIT), {"state after a start from ", which}, 32'h0000_000F);
  regs_meeting_expect(regs_cnt_addr(int'(CNT_RETRAIN)), retrains, {"retrains after starts from ", which});
  regs_clear_loop_states();
  $display("regs: training start from %s restarts the loops in A + 2", which);
endtask

// Manual entry from SEQ_IDLE and from SEQ_WAIT restarts no loop. WAIT runs the offset loop, so the
// offset is forced only in SEQ_IDLE.
task automatic regs_manual_keeps(input bit from_wait);
  logic [31:0] source = from_wait ? RegsCtrlEnable : '0;
  string which = from_wait ? "SEQ_WAIT" : "SEQ_IDLE";

  apb_write(REG_CTRL, source);
  wait_cycles(4);
  regs_force_loop_states(!from_wait);
  regs_force_after_ctrl(source, RegsCtrlManual, REG_FFE_COEF_BASE, 2);
  regs_meeting_expect(REG_STATUS, 32'(SEQ_MANUAL), {"state after manual entry from ", which},
                      32'h0000_000F);
  regs_meeting_expect(REG_FFE_COEF_BASE, RegsProbeWord,
                      {"FFE force in A + 2 of a manual entry from ", which});
  regs_expect_loop_states(1'b1, !from_wait, {"manual entry from ", which});
  regs_clear_loop_states();
  apb_write(REG_CTRL, RegsCtrlEnable);
  $display("regs: manual entry from %s keeps every loop state", which);
endtask

// AGC_GAIN, BW and BW_TRAIN forces in the first cycle after a reset meet the restart of the training
// start, which wins. The words are out of range, so an applied force would count in CNT_SAT_FE.
task automatic regs_first_cycle_front_end(input bit soft_reset);
  logic [APB_ADDR_W-1:0] targets[3] = '{REG_AGC_GAIN, REG_BW, REG_BW_TRAIN};
  logic [31:0] restarted[3] = '{32'(AGC_GAIN_INIT_DEF), '0, '0};
  logic [31:0] count;
  string which = soft_reset ? "soft reset" : "rst_n";

  foreach (targets[i]) begin
    apb_read(regs_cnt_addr(int'(CNT_SAT_FE)), count);
    regs_leave_reset(soft_reset);
    apb_write(targets[i], 32'h7FFF_FFFF);
    wait_cycles(4);
    regs_meeting_expect(targets[i], restarted[i], {"first-cycle force after ", which});
    if (!soft_reset) count = '0;
    regs_meeting_expect(regs_cnt_addr(int'(CNT_SAT_FE)), count,
                        {"CNT_SAT_FE after a first-cycle force after ", which});
  end
endtask

// MANUAL_MODE reaches the loops in A + 2. In TRACK the offset loop pulls a forced offset towards the
// quiet line's 0 by nearly the same amount in every update, which TRACK pulses of three and two cycles
// measure. An OFFSET force in A + 2 of the TRACK write then meets the first update and wins, so with
// the HOLD write in A + 4 the offset keeps exactly three updates, those of A + 3 to A + 5.
localparam logic [31:0] RegsOffsetStart = 32'h0040_0000;

task automatic regs_offset_pulse(input logic [31:0] tracking, input logic [31:0] held,
                                 input bit back_to_back, input bit force_in_pulse, output int pulled);
  logic [31:0] word;

  apb_write(REG_OFFSET, RegsOffsetStart);
  apb_write(REG_MANUAL_MODE, tracking);
  if (force_in_pulse) begin
    apb.back_to_back();
    apb_write(REG_OFFSET, RegsOffsetStart);
  end
  if (back_to_back) apb.back_to_back();
  apb_write(REG_MANUAL_MODE, held);
  wait_cycles(4);
  apb_read(REG_OFFSET, word);
  pulled = int'(RegsOffsetStart) - int'($signed(word));
endtask

task automatic regs_manual_mode_cycle();
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] held;
  logic [31:0] tracking;
  int three;
  int two;
  int after_force;
  int updates;

  foreach (modes[k]) modes[k] = MODE_HOLD;
  held = manual_word(modes, 0);
  modes[LOOP_OFS] = MODE_TRACK;
  tracking = manual_word(modes, 0);
  apb_write(REG_MANUAL_MODE, held);
  apb_write(REG_CTRL, RegsCtrlManual);
  wait_cycles(4);

  regs_offset_pulse(tracking, held, 1'b0, 1'b0, three);
  regs_offset_pulse(tracking, held, 1'b1, 1'b0, two);
  regs_offset_pulse(tracking, held, 1'b1, 1'b1, after_force);
  updates = (three > 0) ? (6 * after_force + three) / (2 * three) : -1;
  $display("regs: offset pulled by %0d in three TRACK cycles, %0d in two, %0d after a force in A + 2",
           three, two, after_force);
  if (three <= 0 || 2 * three - 3 * two > three / 50 + 2 || 3 * two - 2 * three > three / 50 + 2) begin
    regs_meeting_misses++;
    $display("regs: MISS offset pulses of three and two cycles pulled by %0d and %0d", three, two);
  end
  if (updates != 3) begin
    regs_meeting_misses++;
    $display("regs: MISS %0d offset updates after a force in A + 2 of a MANUAL_MODE write, expected 3",
             updates);
  end

  apb_write(REG_OFFSET, '0);
  apb_write(REG_CTRL, RegsCtrlEnable);
endtask

task automatic test_regs();
  // A quiet line: random ADC codes would raise slicer errors and clips that the counters count
  force adc_data = '0;
  u_phy.illegal_every = 0;
  u_phy.free_run(1'b0, 1'b0);
  role_master = 1'b0;

  // Access in the first cycle after rst_n
  apply_reset();
  apb.back_to_back();
  apb_read_expect(REG_ID, ID_VALUE);
  cover_apb_first_cycle++;

  regs_expect_reset_values();
  regs_read_write();
  regs_errors();
  regs_counter_clear();
  regs_snapshot_window();
  regs_readback_during_adaptation();
  regs_soft_reset();
  regs_first_cycle(1'b1);
  regs_first_cycle(1'b0);
  regs_first_cycle_restart(1'b0);
  regs_first_cycle_restart(1'b1);
  regs_retrain_with_snapshot();
  regs_retrain_ignored();
  regs_soft_reset_keeps();
  regs_first_cycle_forced_gain();
  regs_reset_counts(1'b1);
  regs_reset_counts(1'b0);
  regs_enable_meets_event();
  regs_start_restart(1'b0);
  regs_start_restart(1'b1);
  regs_manual_keeps(1'b0);
  regs_manual_keeps(1'b1);
  regs_first_cycle_front_end(1'b1);
  regs_first_cycle_front_end(1'b0);
  regs_manual_mode_cycle();
  if (regs_meeting_misses != 0)
    fail($sformatf("%0d checks of meetings missed (lines marked MISS)", regs_meeting_misses));

  // The first STATUS read after rst_n as master
  role_master = 1'b1;
  regs_leave_reset(1'b0);
  apb_read_expect(REG_STATUS, 32'(SEQ_WAIT) | 32'(1 << STATUS_RETRAIN_BUSY) |
                  32'(1 << STATUS_ROLE_MASTER));
  role_master = 1'b0;

  // rst_n brings back every reset value, and the first access after it is served
  apb_write(REG_MSE_CFG, 32'd3);
  apb_write(REG_IRQ_ENABLE, 32'h3F);
  apply_reset(4);
  apb.back_to_back();
  apb_read_expect(REG_SNAP_STATUS, '0);
  cover_apb_first_cycle++;
  regs_expect_reset_values();
endtask

// Prints the register map of dfy_pkg in the form that regs_dump.c prints from dfy_regs.h
module dfy_regs_dump;
  import dfy_pkg::*;

  typedef logic [31:0] word_t;

  function automatic word_t mask(input int unsigned lsb, input int unsigned width);
    return ((word_t'(1) << width) - 1) << lsb;
  endfunction

  function automatic word_t gear_word(input gear_t g);
    return word_t'(g.shift) << GEAR_SHIFT_LSB | word_t'(g.shift2) << GEAR_SHIFT2_LSB |
        word_t'(g.dwell) << GEAR_DWELL_LSB;
  endfunction

  function automatic word_t leak_reset();
    return word_t'(LEAK_SHIFT_DEF) << LEAK_SHIFT_LSB |
        word_t'(LEAK_INTERVAL_DEF) << LEAK_INTERVAL_LSB;
  endfunction

  function automatic string sched_name(input sched_e value);
    string name = value.name();
    return name.substr(6, name.len() - 1);
  endfunction

  task automatic show(input string name, input word_t value);
    $display("%s 0x%08x", name, value);
  endtask

  task automatic field(input string name, input int unsigned lsb, input int unsigned width);
    show({name, "_SHIFT"}, lsb);
    show({name, "_MASK"}, mask(lsb, width));
  endtask

  initial begin
    show("ID_VALUE", ID_VALUE);

    // Addresses
    show("REG_ID", 32'(REG_ID));
    show("REG_CTRL", 32'(REG_CTRL));
    show("REG_CMD", 32'(REG_CMD));
    show("REG_STATUS", 32'(REG_STATUS));
    show("REG_IRQ_STATUS", 32'(REG_IRQ_STATUS));
    show("REG_IRQ_ENABLE", 32'(REG_IRQ_ENABLE));
    show("REG_FREEZE", 32'(REG_FREEZE));
    show("REG_FORCE_PI", 32'(REG_FORCE_PI));
    show("REG_FORCE_AGC", 32'(REG_FORCE_AGC));
    show("REG_MANUAL_MODE", 32'(REG_MANUAL_MODE));
    show("REG_TRAIN_FAIL", 32'(REG_TRAIN_FAIL));
    show("REG_EC_CFG", 32'(REG_EC_CFG));
    show("REG_EC_LEAK", 32'(REG_EC_LEAK));
    show("REG_FFE_CFG", 32'(REG_FFE_CFG));
    show("REG_FFE_LEAK", 32'(REG_FFE_LEAK));
    show("REG_DFE_CFG", 32'(REG_DFE_CFG));
    show("REG_DFE_LEAK", 32'(REG_DFE_LEAK));
    show("REG_AGC_CFG", 32'(REG_AGC_CFG));
    show("REG_TR_CFG", 32'(REG_TR_CFG));
    show("REG_SEQ_TIMEOUT_ECHO", 32'(REG_SEQ_TIMEOUT_ECHO));
    show("REG_SEQ_TIMEOUT_ACQ", 32'(REG_SEQ_TIMEOUT_ACQ));
    show("REG_SEQ_TIMEOUT_QUALIFY", 32'(REG_SEQ_TIMEOUT_QUALIFY));
    show("REG_MSE_CFG", 32'(REG_MSE_CFG));
    show("REG_DD_THRESH", 32'(REG_DD_THRESH));
    show("REG_QUAL_THRESH", 32'(REG_QUAL_THRESH));
    show("REG_QUAL_TIME", 32'(REG_QUAL_TIME));
    show("REG_LOSS_THRESH", 32'(REG_LOSS_THRESH));
    show("REG_LOSS_TIME", 32'(REG_LOSS_TIME));
    show("REG_LEVEL_MIN", 32'(REG_LEVEL_MIN));
    show("REG_FAR_END_THRESH", 32'(REG_FAR_END_THRESH));
    show("REG_EC_TAIL", 32'(REG_EC_TAIL));
    show("REG_GEAR_BASE", 32'(REG_GEAR_BASE));
    show("GEAR_SCHED_STRIDE", GEAR_SCHED_STRIDE);
    show("GEAR_COUNT", GEAR_COUNT);
    for (int s = 0; s < NUM_SCHED; s++) begin
      show({"SCHED_", sched_name(sched_e'(s))}, s);
    end
    show("REG_MSE", 32'(REG_MSE));
    show("REG_LEVEL", 32'(REG_LEVEL));
    show("REG_AGC_GAIN", 32'(REG_AGC_GAIN));
    show("REG_OFFSET", 32'(REG_OFFSET));
    show("REG_BW", 32'(REG_BW));
    show("REG_PI_CODE", 32'(REG_PI_CODE));
    show("REG_FREQ", 32'(REG_FREQ));
    show("REG_SNAP_STATUS", 32'(REG_SNAP_STATUS));
    show("REG_BW_TRAIN", 32'(REG_BW_TRAIN));
    show("REG_CNT_BASE", 32'(REG_CNT_BASE));
    show("REG_CNT_CLEAR", 32'(REG_CNT_CLEAR));
    for (cnt_e c = c.first();; c = c.next()) begin
      show(c.name(), 32'(c));
      if (c == c.last()) break;
    end
    show("NUM_CNT", NUM_CNT);
    show("CNT_MASK", mask(0, CNT_W));
    show("CNT_MAX", mask(0, CNT_W));
    show("REG_EC_COEF_BASE", 32'(REG_EC_COEF_BASE));
    show("REG_FFE_COEF_BASE", 32'(REG_FFE_COEF_BASE));
    show("REG_DFE_COEF_BASE", 32'(REG_DFE_COEF_BASE));
    show("EC_TAPS", EC_TAPS);
    show("EC_TAIL_INDEX", EC_TAIL_INDEX);
    show("REG_EC_TAIL_GAIN", 32'(REG_EC_COEF_BASE) + 4 * EC_TAIL_INDEX);
    show("FFE_TAPS", FFE_TAPS);
    show("DFE_TAPS", DFE_TAPS);
    for (loop_e l = l.first();; l = l.next()) begin
      show(l.name(), 32'(l));
      if (l == l.last()) break;
    end
    show("NUM_LOOPS", NUM_LOOPS);
    for (loop_mode_e m = m.first();; m = m.next()) begin
      show(m.name(), 32'(m));
      if (m == m.last()) break;
    end
    for (seq_state_e q = q.first();; q = q.next()) begin
      show(q.name(), 32'(q));
      if (q == q.last()) break;
    end

    // Fields
    field("CTRL_ENABLE", CTRL_ENABLE, 1);
    field("CTRL_SOFT_RESET", CTRL_SOFT_RESET, 1);
    field("CTRL_MANUAL", CTRL_MANUAL, 1);
    field("CMD_RETRAIN", CMD_RETRAIN, 1);
    field("CMD_SNAPSHOT", CMD_SNAPSHOT, 1);
    field("STATUS_STATE", STATUS_STATE_LSB, STATUS_STATE_W);
    field("STATUS_LINK_OK", STATUS_LINK_OK, 1);
    field("STATUS_ROLE_MASTER", STATUS_ROLE_MASTER, 1);
    field("STATUS_RETRAIN_BUSY", STATUS_RETRAIN_BUSY, 1);
    field("IRQ_LINK_UP", IRQ_LINK_UP, 1);
    field("IRQ_LINK_DOWN", IRQ_LINK_DOWN, 1);
    field("IRQ_SNAP_DONE", IRQ_SNAP_DONE, 1);
    field("IRQ_CNT_SAT", IRQ_CNT_SAT, 1);
    field("IRQ_TRAIN_FAIL", IRQ_TRAIN_FAIL, 1);
    field("IRQ_SLIP", IRQ_SLIP, 1);
    show("IRQ_ALL_MASK", mask(0, IRQ_W));
    show("FREEZE_MASK", mask(0, NUM_LOOPS));
    field("FORCE_PI_CODE", FORCE_PI_CODE_LSB, PI_W);
    field("FORCE_PI_ENABLE", FORCE_ENABLE, 1);
    field("FORCE_AGC_GAIN", FORCE_AGC_GAIN_LSB, AGC_GAIN_W);
    field("FORCE_AGC_ENABLE", FORCE_ENABLE, 1);
    for (int l = 0; l < NUM_LOOPS; l++) begin
      field($sformatf("MANUAL_MODE_LOOP(%0d)", l), MANUAL_MODE_LOOP_W * l, MANUAL_MODE_LOOP_W);
    end
    field("MANUAL_MODE_GEAR", MANUAL_MODE_GEAR_LSB, GEAR_IDX_W);
    field("TRAIN_FAIL_ECHO_TIMEOUT", FAIL_ECHO_TIMEOUT, 1);
    field("TRAIN_FAIL_FAR_END_IN_ECHO", FAIL_FAR_END_IN_ECHO, 1);
    field("TRAIN_FAIL_ACQ_TIMEOUT", FAIL_ACQ_TIMEOUT, 1);
    field("TRAIN_FAIL_SEARCH", FAIL_SEARCH, 1);
    field("TRAIN_FAIL_QUALIFY_TIMEOUT", FAIL_QUALIFY_TIMEOUT, 1);
    field("EC_CFG_BULK_DELAY", EC_CFG_BULK_LSB, EC_BULK_W);
    field("EC_TAIL_K1", EC_TAIL_K1_LSB, EC_TAIL_K1_W);
    field("EC_TAIL_K2", EC_TAIL_K2_LSB, EC_TAIL_K2_W);
    field("EC_TAIL_ADD", EC_TAIL_ADD, 1);
    field("LEAK_SHIFT", LEAK_SHIFT_LSB, SHIFT_W);
    field("LEAK_INTERVAL", LEAK_INTERVAL_LSB, LEAK_INTERVAL_W);
    field("FFE_CFG_MAIN_VALUE", FFE_CFG_MAIN_VALUE_LSB, FFE_COEF_W);
    field("FFE_CFG_MAIN_POS", FFE_CFG_MAIN_POS_LSB, FFE_POS_W);
    field("DFE_CFG_SLICER_LEVEL", DFE_CFG_LEVEL_LSB, LEVEL_W);
    field("DFE_CFG_LARGE_ERR", DFE_CFG_LARGE_ERR_LSB, ERR_W - 1);
    field("AGC_CFG_TARGET", AGC_CFG_TARGET_LSB, X_W - 1);
    field("AGC_CFG_GAIN_INIT", AGC_CFG_GAIN_INIT_LSB, AGC_GAIN_W);
    field("TR_CFG_HYSTERESIS", TR_CFG_HYST_LSB, PI_W);
    field("TR_CFG_DEAD_BAND", TR_CFG_DEAD_BAND_LSB, TR_DEAD_BAND_W);
    field("TR_CFG_FREQ_LIMIT", TR_CFG_FREQ_LIMIT_LSB, TR_FREQ_LIMIT_W);
    field("TR_CFG_SEARCH_DWELL", TR_CFG_SEARCH_DWELL_LSB, TR_SEARCH_DWELL_W);
    show("SEQ_TIMEOUT_MASK", mask(0, DWELL_W));
    show("MSE_CFG_SHIFT_MASK", mask(0, MSE_SHIFT_W));
    show("THRESH_MASK", mask(0, MSE_W));
    show("TIME_MASK", mask(0, DWELL_W));
    show("LEVEL_MIN_MASK", mask(0, Z_W - 1));
    show("MSE_MASK", mask(0, MSE_W));
    show("LEVEL_MASK", mask(0, Z_W - 1));
    show("PI_CODE_MASK", mask(0, PI_W));
    field("GEAR_SHIFT", GEAR_SHIFT_LSB, SHIFT_W);
    field("GEAR_SHIFT2", GEAR_SHIFT2_LSB, SHIFT_W);
    field("GEAR_DWELL", GEAR_DWELL_LSB, DWELL_W);
    field("SNAP_STATUS_SEQ", SNAP_STATUS_SEQ_LSB, SNAP_SEQ_W);
    field("SNAP_STATUS_VALID", SNAP_STATUS_VALID, 1);

    // Reset values
    show("CTRL_RESET", word_t'(1) << CTRL_ENABLE);
    show("IRQ_ENABLE_RESET", 0);
    show("FREEZE_RESET", 0);
    show("FORCE_PI_RESET", 0);
    show("FORCE_AGC_RESET", word_t'(AGC_GAIN_INIT_DEF) << FORCE_AGC_GAIN_LSB);
    show("MANUAL_MODE_RESET", 0);
    show("EC_CFG_RESET", word_t'(EC_BULK_DEF) << EC_CFG_BULK_LSB);
    show("EC_LEAK_RESET", leak_reset());
    show("FFE_CFG_RESET",
         word_t'(FFE_MAIN_VALUE_DEF) << FFE_CFG_MAIN_VALUE_LSB |
                          word_t'(FFE_MAIN_POS_DEF) << FFE_CFG_MAIN_POS_LSB);
    show("FFE_LEAK_RESET", leak_reset());
    show("DFE_CFG_RESET",
         word_t'(SLICER_LEVEL_DEF) << DFE_CFG_LEVEL_LSB |
                          word_t'(LARGE_ERR_DEF) << DFE_CFG_LARGE_ERR_LSB);
    show("DFE_LEAK_RESET", leak_reset());
    show("AGC_CFG_RESET",
         word_t'(AGC_TARGET_DEF) << AGC_CFG_TARGET_LSB |
                          word_t'(AGC_GAIN_INIT_DEF) << AGC_CFG_GAIN_INIT_LSB);
    show("TR_CFG_RESET",
         word_t'(TR_HYST_DEF) << TR_CFG_HYST_LSB |
                         word_t'(TR_DEAD_BAND_DEF) << TR_CFG_DEAD_BAND_LSB |
                         word_t'(TR_FREQ_LIMIT_DEF) << TR_CFG_FREQ_LIMIT_LSB |
                         word_t'(TR_SEARCH_DWELL_DEF) << TR_CFG_SEARCH_DWELL_LSB);
    show("SEQ_TIMEOUT_ECHO_RESET", word_t'(TIMEOUT_ECHO_DEF));
    show("SEQ_TIMEOUT_ACQ_RESET", word_t'(TIMEOUT_ACQ_DEF));
    show("SEQ_TIMEOUT_QUALIFY_RESET", word_t'(TIMEOUT_QUALIFY_DEF));
    show("MSE_CFG_RESET", word_t'(MSE_SHIFT_DEF));
    show("DD_THRESH_RESET", word_t'(DD_THRESH_DEF));
    show("QUAL_THRESH_RESET", word_t'(QUAL_THRESH_DEF));
    show("QUAL_TIME_RESET", word_t'(QUAL_TIME_DEF));
    show("LOSS_THRESH_RESET", word_t'(LOSS_THRESH_DEF));
    show("LOSS_TIME_RESET", word_t'(LOSS_TIME_DEF));
    show("LEVEL_MIN_RESET", word_t'(LEVEL_MIN_DEF));
    show("FAR_END_THRESH_RESET", word_t'(FAR_END_THRESH_DEF));
    show("EC_TAIL_RESET", 0);
    for (int s = 0; s < NUM_SCHED; s++) begin
      gear_table_t table_row;
      table_row = gear_defaults(sched_e'(s));
      for (int g = 0; g < GEAR_COUNT; g++) begin
        show($sformatf("GEAR_%s_%0d_RESET", sched_name(sched_e'(s)), g), gear_word(table_row[g]));
      end
    end
    $finish;
  end
endmodule

// Register bank: coefficient forces, unit accesses in soft reset, counters
module dfy_regs_formal
  import dfy_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [APB_ADDR_W-1:0] paddr,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic        [APB_DATA_W-1:0] pwdata,
    input logic        [    WORD_W-1:0] read_data,
    input logic        [   LOOP_TR-1:0] sat_events,
    input seq_status_t                  status,
    input logic                         adc_clip,
    input logic                         tx_illegal,
    input logic                         large_err,
    input logic        [      PI_W-1:0] pi_code,
    input logic signed [    FREQ_W-1:0] freq,
    input logic                         slip_fwd,
    input logic                         slip_bwd,
    input logic                         tr_sat_event,
    input logic                         role_master
);

  localparam logic [CNT_W-1:0] CountMax = '1;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Unit side
  dfy_loop_if ec_loop ();
  dfy_loop_if ffe_loop ();
  dfy_loop_if dfe_loop ();
  dfy_loop_if agc_loop ();
  dfy_loop_if bw_loop ();
  dfy_loop_if ofs_loop ();
  dfy_timing_if timing ();
  dfy_cfg_if cfg ();

  assign ec_loop.read_data = read_data;
  assign ffe_loop.read_data = read_data;
  assign dfe_loop.read_data = read_data;
  assign agc_loop.read_data = read_data;
  assign bw_loop.read_data = read_data;
  assign ofs_loop.read_data = read_data;
  assign ec_loop.sat_event = sat_events[LOOP_EC];
  assign ffe_loop.sat_event = sat_events[LOOP_FFE];
  assign dfe_loop.sat_event = sat_events[LOOP_DFE];
  assign agc_loop.sat_event = sat_events[LOOP_AGC];
  assign bw_loop.sat_event = sat_events[LOOP_BW];
  assign ofs_loop.sat_event = sat_events[LOOP_OFS];
  assign timing.pi_code = pi_code;
  assign timing.freq = freq;
  assign timing.slip_fwd = slip_fwd;
  assign timing.slip_bwd = slip_bwd;
  assign timing.sat_event = tr_sat_event;
  assign timing.role_master = role_master;
  assign cfg.status = status;
  assign cfg.adc_clip = adc_clip;
  assign cfg.tx_illegal = tx_illegal;
  assign cfg.large_err = large_err;

  // Design under proof
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  dsp_rst_n;

  dfy_apb_regs u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .dsp_rst_n(dsp_rst_n),
      .ec_loop  (ec_loop),
      .ffe_loop (ffe_loop),
      .dfe_loop (dfe_loop),
      .agc_loop (agc_loop),
      .bw_loop  (bw_loop),
      .ofs_loop (ofs_loop),
      .timing   (timing),
      .cfg      (cfg)
  );

  // Legal APB3 master
  logic                  setup_q;
  logic                  waiting_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
  end

  always_comb begin
    if (penable) assume (psel);
    if (started) begin
      assume (penable == (setup_q || waiting_q));
      if (penable) assume (paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q);
    end
  end

  // Expected force from the completed transfer
  logic                  complete;
  logic                  good_write;
  logic [REG_WORD_W-1:0] word;
  logic [   LOOP_TR-1:0] expect_force;
  logic [COEF_IDX_W-1:0] expect_index;
  logic                  cmd_write;

  assign complete = psel && penable && pready;
  assign good_write = complete && pwrite && !pslverr;
  assign word = reg_word(paddr);

  function automatic logic in_window(input logic [REG_WORD_W-1:0] address,
                                     input logic [REG_WORD_W-1:0] first,
                                     input logic [REG_WORD_W-1:0] count);
    return address >= first && address < first + count;
  endfunction

  always_comb begin
    expect_force = '0;
    expect_index = '0;
    if (in_window(word, reg_word(REG_EC_COEF_BASE), REG_WORD_W'(EC_TAPS)) ||
        word == reg_word(REG_EC_COEF_BASE) + REG_WORD_W'(EC_TAIL_INDEX)) begin
      expect_force[LOOP_EC] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_EC_COEF_BASE));
    end
    if (in_window(word, reg_word(REG_FFE_COEF_BASE), REG_WORD_W'(FFE_TAPS))) begin
      expect_force[LOOP_FFE] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_FFE_COEF_BASE));
    end
    if (in_window(word, reg_word(REG_DFE_COEF_BASE), REG_WORD_W'(DFE_TAPS))) begin
      expect_force[LOOP_DFE] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_DFE_COEF_BASE));
    end
    expect_force[LOOP_AGC] = word == reg_word(REG_AGC_GAIN);
    expect_force[LOOP_OFS] = word == reg_word(REG_OFFSET);
    expect_force[LOOP_BW]  = word == reg_word(REG_BW) || word == reg_word(REG_BW_TRAIN);
    if (word == reg_word(REG_BW_TRAIN)) expect_index = COEF_IDX_W'(1);
  end

  assign cmd_write = good_write && word == reg_word(REG_CMD);

  // Accesses that need a unit
  logic needs_unit;

  always_comb begin
    needs_unit = expect_force != '0;
    if (!pwrite) begin
      needs_unit = needs_unit || word == reg_word(REG_STATUS) || word == reg_word(REG_MSE) ||
          word == reg_word(REG_LEVEL) || word == reg_word(REG_FREQ);
    end
    if (pwrite && word == reg_word(REG_CMD)) begin
      needs_unit = pwdata[CMD_RETRAIN] || pwdata[CMD_SNAPSHOT];
    end
  end

  // Soft reset as the CTRL writes set it. It still covers the access phase of the
  // clearing write.
  logic soft_reset;
  logic soft_reset_q;
  logic [SNAP_SEQ_W-1:0] snap_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_reset <= 1'b0;
    end else if (complete && pwrite && word == reg_word(REG_CTRL)) begin
      soft_reset <= pwdata[CTRL_SOFT_RESET];
    end
    soft_reset_q <= rst_n && soft_reset;
    snap_seq_q   <= u_bank.u_coef_window.snap_seq;
  end

  // Unit pulses as the bank drives them
  logic [LOOP_TR-1:0] force_valid;
  logic [LOOP_TR-1:0] force_valid_q;
  logic               unit_pulse;

  assign force_valid[LOOP_EC] = ec_loop.force_valid;
  assign force_valid[LOOP_FFE] = ffe_loop.force_valid;
  assign force_valid[LOOP_DFE] = dfe_loop.force_valid;
  assign force_valid[LOOP_AGC] = agc_loop.force_valid;
  assign force_valid[LOOP_BW] = bw_loop.force_valid;
  assign force_valid[LOOP_OFS] = ofs_loop.force_valid;
  assign unit_pulse = force_valid != '0 || ec_loop.snap_req || cfg.ctrl.retrain;

  always_ff @(posedge clk) force_valid_q <= force_valid;

  always_comb begin
    if (started && rst_n) begin
      // A force reaches exactly the addressed coefficient, once, with the written word
      assert (force_valid == (good_write ? expect_force : '0));
      assert ((force_valid & (force_valid - 1'b1)) == '0);
      if (force_valid != '0) assert (force_valid_q == '0);
      if (force_valid[LOOP_EC] || force_valid[LOOP_FFE] || force_valid[LOOP_DFE]) begin
        assert (ec_loop.force_index == expect_index);
      end
      if (force_valid[LOOP_EC]) assert (ec_loop.force_data == pwdata);
      if (force_valid[LOOP_FFE]) assert (ffe_loop.force_data == pwdata);
      if (force_valid[LOOP_DFE]) assert (dfe_loop.force_data == pwdata);
      if (force_valid[LOOP_AGC]) assert (agc_loop.force_data == pwdata);
      if (force_valid[LOOP_BW]) assert (bw_loop.force_data == pwdata);
      if (force_valid[LOOP_BW]) assert (bw_loop.force_index == expect_index);
      if (force_valid[LOOP_OFS]) assert (ofs_loop.force_data == pwdata);
      assert (ec_loop.snap_req == (cmd_write && pwdata[CMD_SNAPSHOT]));
      assert (cfg.ctrl.retrain == (cmd_write && pwdata[CMD_RETRAIN]));

      // A unit access is refused exactly in soft reset, reads 0 and sends nothing
      assert (dsp_rst_n == !soft_reset);
      if (soft_reset) assert (!unit_pulse);
      if (soft_reset_q) assert (u_bank.u_coef_window.snap_seq == snap_seq_q);
      if (complete && needs_unit) assert (pslverr == soft_reset);
      if (complete && needs_unit && soft_reset) assert (prdata == '0);

      // The bank's own registers are served in soft reset too
      if (complete && pwrite && word == reg_word(REG_CMD) && !needs_unit) assert (!pslverr);
      if (complete && !pwrite && word == reg_word(REG_ID)) begin
        assert (!pslverr);
        assert (prdata == ID_VALUE);
      end
      if (complete && !pwrite && word == reg_word(REG_PI_CODE)) begin
        assert (!pslverr);
        assert (prdata == APB_DATA_W'(pi_code));
      end
    end
  end

  // Counter model
  logic [NUM_CNT-1:0] events;
  logic [NUM_CNT-1:0] clear;
  logic [NUM_CNT-1:0][CNT_W-1:0] model;

  always_comb begin
    events = '0;
    events[CNT_LINK_LOSS] = status.link_loss_event;
    events[CNT_RETRAIN] = status.retrain_event;
    events[CNT_ADC_CLIP] = adc_clip;
    events[CNT_SAT_EC] = sat_events[LOOP_EC];
    events[CNT_SAT_FFE] = sat_events[LOOP_FFE];
    events[CNT_SAT_DFE] = sat_events[LOOP_DFE];
    events[CNT_SAT_FE] = sat_events[LOOP_AGC] || sat_events[LOOP_BW] || sat_events[LOOP_OFS];
    events[CNT_SAT_TR] = tr_sat_event;
    events[CNT_ILLEGAL_TX] = tx_illegal;
    events[CNT_LARGE_ERR] = large_err;
    events[CNT_SLIP_FWD] = slip_fwd;
    events[CNT_SLIP_BWD] = slip_bwd;
    clear = (good_write && word == reg_word(REG_CNT_CLEAR)) ? pwdata[NUM_CNT-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CNT; i++) begin
      if (!rst_n || clear[i]) begin
        model[i] <= '0;
      end else if (events[i] && model[i] != CountMax) begin
        model[i] <= model[i] + 1'b1;
      end
    end
  end

  // Counters follow the model and read back through APB
  logic [REG_WORD_W-1:0] count_offset;
  assign count_offset = word - reg_word(REG_CNT_BASE);

  always_comb begin
    if (started) begin
      assert (u_bank.u_counters.counts == model);
      if (complete && !pwrite && count_offset < REG_WORD_W'(NUM_CNT)) begin
        assert (!pslverr);
        assert (prdata == APB_DATA_W'(model[count_offset]));
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (force_valid[LOOP_FFE] && ec_loop.force_index == COEF_IDX_W'(FFE_TAPS - 1));
      cover (clear[CNT_SLIP_BWD] && slip_bwd);
      cover (complete && pwrite && expect_force != '0 && pslverr);
      cover (complete && !pwrite && word == reg_word(REG_AGC_GAIN) && pslverr);
      cover (complete && !pwrite && word == reg_word(REG_STATUS) && pslverr);
      cover (complete && !pwrite && word == reg_word(REG_PI_CODE) && soft_reset);
      cover (complete && pwrite && word == reg_word(REG_CMD) && !needs_unit && soft_reset);
    end
  end

endmodule

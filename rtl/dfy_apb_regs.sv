// APB3 register bank of the receive DSP. A transfer is captured in its setup
// phase and completes in the next cycle, so every access has zero wait states
// and the response comes from flops, not from paddr. A transfer whose setup
// phase fell in reset is captured in the first cycle after it and completes
// one cycle later. CTRL.SOFT_RESET holds the DSP units in reset while the bank
// keeps its registers and answers accesses that do not need a unit.
module dfy_apb_regs
  import dfy_pkg::*;
#(
    parameter int unsigned EC_TAP_COUNT  = EC_TAPS,
    parameter int unsigned FFE_TAP_COUNT = FFE_TAPS,
    parameter int unsigned DFE_TAP_COUNT = DFE_TAPS
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic              [APB_ADDR_W-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic              [APB_DATA_W-1:0] pwdata,
    output logic              [APB_DATA_W-1:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    output logic                               irq,
    output logic                               dsp_rst_n,
           dfy_loop_if.regs                    ec_loop,
           dfy_loop_if.regs                    ffe_loop,
           dfy_loop_if.regs                    dfe_loop,
           dfy_loop_if.regs                    agc_loop,
           dfy_loop_if.regs                    bw_loop,
           dfy_loop_if.regs                    ofs_loop,
           dfy_timing_if.regs                  timing,
           dfy_cfg_if.regs                     cfg
);

  // Transfer capture
  logic armed;
  logic capture;
  logic [REG_WORD_W-1:0] word;
  logic write;
  logic [APB_DATA_W-1:0] wdata;

  assign capture = psel && !armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      word  <= '0;
      write <= 1'b0;
      wdata <= '0;
    end else begin
      armed <= capture;
      if (capture) begin
        word  <= reg_word(paddr);
        write <= pwrite;
        wdata <= pwdata;
      end
    end
  end

  // The access phase ends in the cycle after capture. The master's penable
  // is not needed to find it.
  logic unused_penable;
  assign unused_penable = penable;

  // Register blocks
  logic enable;
  logic manual;
  logic soft_reset;
  logic write_strobe;
  logic access_error;

  logic config_hit;
  logic [APB_DATA_W-1:0] config_rdata;
  logic [NUM_LOOPS-1:0] freeze;

  logic [NUM_CNT-1:0] count_events;
  logic count_hit;
  logic count_writable;
  logic [APB_DATA_W-1:0] count_rdata;
  logic count_saturated;

  logic [IRQ_W-1:0] irq_events;
  logic irq_hit;
  logic [APB_DATA_W-1:0] irq_rdata;

  logic window_hit;
  logic window_writable;
  logic window_blocked;
  logic [APB_DATA_W-1:0] window_rdata;
  logic [LOOP_TR-1:0] force_valid;
  logic [COEF_IDX_W-1:0] force_index;
  logic snap_req;
  logic retrain;

  logic status_hit;
  logic status_blocked;
  logic [APB_DATA_W-1:0] status_rdata;

  dfy_regs_config u_config (
      .clk         (clk),
      .rst_n       (rst_n),
      .word        (word),
      .write_strobe(write_strobe),
      .wdata       (wdata),
      .hit         (config_hit),
      .rdata       (config_rdata),
      .enable      (enable),
      .soft_reset  (soft_reset),
      .manual      (manual),
      .freeze      (freeze),
      .manual_cfg  (cfg.manual),
      .ec_cfg      (cfg.ec),
      .ffe_cfg     (cfg.ffe),
      .dfe_cfg     (cfg.dfe),
      .fe_cfg      (cfg.fe),
      .tr_cfg      (cfg.tr),
      .seq_cfg     (cfg.seq)
  );

  dfy_regs_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .word        (word),
      .write_strobe(write_strobe),
      .wdata       (wdata[NUM_CNT-1:0]),
      .events      (count_events),
      .hit         (count_hit),
      .writable    (count_writable),
      .rdata       (count_rdata),
      .saturated   (count_saturated)
  );

  dfy_regs_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .word        (word),
      .write_strobe(write_strobe),
      .wdata       (wdata[IRQ_W-1:0]),
      .events      (irq_events),
      .fail_events (cfg.status.fail_event),
      .hit         (irq_hit),
      .rdata       (irq_rdata),
      .irq         (irq)
  );

  dfy_regs_coef_window #(
      .EC_TAP_COUNT (EC_TAP_COUNT),
      .FFE_TAP_COUNT(FFE_TAP_COUNT),
      .DFE_TAP_COUNT(DFE_TAP_COUNT)
  ) u_coef_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_reset    (soft_reset),
      .capture       (capture),
      .paddr         (paddr),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .word          (word),
      .write         (write),
      .wdata         (wdata),
      .hit           (window_hit),
      .writable      (window_writable),
      .blocked       (window_blocked),
      .rdata         (window_rdata),
      .force_valid   (force_valid),
      .force_index   (force_index),
      .snap_req      (snap_req),
      .retrain       (retrain),
      .ec_read_index (ec_loop.read_index),
      .ffe_read_index(ffe_loop.read_index),
      .dfe_read_index(dfe_loop.read_index),
      .bw_read_index (bw_loop.read_index),
      .ec_read_data  (ec_loop.read_data),
      .ffe_read_data (ffe_loop.read_data),
      .dfe_read_data (dfe_loop.read_data),
      .agc_read_data (agc_loop.read_data),
      .bw_read_data  (bw_loop.read_data),
      .ofs_read_data (ofs_loop.read_data)
  );

  // Read-only status
  always_comb begin
    status_hit   = 1'b1;
    status_rdata = '0;
    case (word)
      reg_word(REG_ID): status_rdata = ID_VALUE;
      reg_word(
          REG_STATUS
      ): begin
        status_rdata[STATUS_STATE_LSB+:STATUS_STATE_W] = cfg.status.state;
        status_rdata[STATUS_LINK_OK] = cfg.status.link_ok;
        status_rdata[STATUS_ROLE_MASTER] = cfg.status.role_master;
        status_rdata[STATUS_RETRAIN_BUSY] = cfg.status.retrain_busy;
      end
      reg_word(REG_MSE): status_rdata[MSE_W-1:0] = cfg.status.mse;
      reg_word(REG_LEVEL): status_rdata[Z_W-2:0] = cfg.status.level;
      reg_word(REG_PI_CODE): status_rdata[PI_W-1:0] = timing.pi_code;
      reg_word(REG_FREQ): status_rdata = APB_DATA_W'(timing.freq);
      default: status_hit = 1'b0;
    endcase
  end

  // Only ID and PI_CODE can be read in soft reset. The pi_code register is
  // reset by rst_n alone, and every other field comes from a unit in reset.
  assign status_blocked = status_hit && word != reg_word(REG_ID) && word != reg_word(REG_PI_CODE);

  // Response
  logic hit;
  logic writable;

  assign hit = config_hit || count_hit || irq_hit || window_hit || status_hit;
  assign writable = config_hit || (count_hit && count_writable) || irq_hit ||
      (window_hit && window_writable);
  assign access_error = !hit || (write && !writable) ||
      (soft_reset && (window_blocked || status_blocked));
  assign write_strobe = armed && write && !access_error;

  assign pready = rst_n && armed;
  assign pslverr = pready && access_error;
  always_comb begin
    prdata = '0;
    if (pready && !write && !access_error) begin
      prdata = config_rdata | count_rdata | irq_rdata | window_rdata | status_rdata;
    end
  end

  // Counter and interrupt events
  logic link_ok_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_ok_prev <= 1'b0;
    end else begin
      link_ok_prev <= cfg.status.link_ok;
    end
  end

  always_comb begin
    count_events = '0;
    count_events[CNT_LINK_LOSS] = cfg.status.link_loss_event;
    count_events[CNT_RETRAIN] = cfg.status.retrain_event;
    count_events[CNT_ADC_CLIP] = cfg.adc_clip;
    count_events[CNT_SAT_EC] = ec_loop.sat_event;
    count_events[CNT_SAT_FFE] = ffe_loop.sat_event;
    count_events[CNT_SAT_DFE] = dfe_loop.sat_event;
    count_events[CNT_SAT_FE] = agc_loop.sat_event || bw_loop.sat_event || ofs_loop.sat_event;
    count_events[CNT_SAT_TR] = timing.sat_event;
    count_events[CNT_ILLEGAL_TX] = cfg.tx_illegal;
    count_events[CNT_LARGE_ERR] = cfg.large_err;
    count_events[CNT_SLIP_FWD] = timing.slip_fwd;
    count_events[CNT_SLIP_BWD] = timing.slip_bwd;

    irq_events = '0;
    irq_events[IRQ_LINK_UP] = cfg.status.link_up_event;
    irq_events[IRQ_LINK_DOWN] = !cfg.status.link_ok && link_ok_prev;
    irq_events[IRQ_SNAP_DONE] = snap_req;
    irq_events[IRQ_CNT_SAT] = count_saturated;
    irq_events[IRQ_TRAIN_FAIL] = |cfg.status.fail_event;
    irq_events[IRQ_SLIP] = timing.slip_fwd || timing.slip_bwd;
  end

  // Unit controls
  assign dsp_rst_n = rst_n && !soft_reset;
  assign cfg.ctrl.enable = enable;
  assign cfg.ctrl.manual = manual;
  assign cfg.ctrl.retrain = retrain;

  assign ec_loop.freeze = freeze[LOOP_EC];
  assign ffe_loop.freeze = freeze[LOOP_FFE];
  assign dfe_loop.freeze = freeze[LOOP_DFE];
  assign agc_loop.freeze = freeze[LOOP_AGC];
  assign bw_loop.freeze = freeze[LOOP_BW];
  assign ofs_loop.freeze = freeze[LOOP_OFS];
  assign timing.freeze = freeze[LOOP_TR];

  assign ec_loop.force_valid = force_valid[LOOP_EC];
  assign ffe_loop.force_valid = force_valid[LOOP_FFE];
  assign dfe_loop.force_valid = force_valid[LOOP_DFE];
  assign agc_loop.force_valid = force_valid[LOOP_AGC];
  assign bw_loop.force_valid = force_valid[LOOP_BW];
  assign ofs_loop.force_valid = force_valid[LOOP_OFS];

  assign ec_loop.force_index = force_index;
  assign ffe_loop.force_index = force_index;
  assign dfe_loop.force_index = force_index;
  assign agc_loop.force_index = '0;
  assign bw_loop.force_index = force_index;
  assign ofs_loop.force_index = '0;

  assign ec_loop.force_data = wdata;
  assign ffe_loop.force_data = wdata;
  assign dfe_loop.force_data = wdata;
  assign agc_loop.force_data = wdata;
  assign bw_loop.force_data = wdata;
  assign ofs_loop.force_data = wdata;

  assign ec_loop.snap_req = snap_req;
  assign ffe_loop.snap_req = snap_req;
  assign dfe_loop.snap_req = snap_req;
  assign agc_loop.snap_req = 1'b0;
  assign bw_loop.snap_req = 1'b0;
  assign ofs_loop.snap_req = 1'b0;

  assign agc_loop.read_index = '0;
  assign ofs_loop.read_index = '0;

endmodule

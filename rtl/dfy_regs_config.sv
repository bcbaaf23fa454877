// Configuration and control registers of the register bank
module dfy_regs_config
  import dfy_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [REG_WORD_W-1:0] word,
    input  logic                         write_strobe,
    input  logic        [APB_DATA_W-1:0] wdata,
    output logic                         hit,
    output logic        [APB_DATA_W-1:0] rdata,
    output logic                         enable,
    output logic                         soft_reset,
    output logic                         manual,
    output logic        [ NUM_LOOPS-1:0] freeze,
    output manual_cfg_t                  manual_cfg,
    output ec_cfg_t                      ec_cfg,
    output ffe_cfg_t                     ffe_cfg,
    output dfe_cfg_t                     dfe_cfg,
    output fe_cfg_t                      fe_cfg,
    output tr_cfg_t                      tr_cfg,
    output seq_cfg_t                     seq_cfg
);

  localparam int unsigned SchedW = $clog2(NUM_SCHED);
  localparam int unsigned GearWords = NUM_SCHED * GEAR_SCHED_STRIDE / 4;
  localparam int unsigned GearsPerSched = GEAR_SCHED_STRIDE / 4;
  localparam logic [REG_WORD_W-1:0] GearFirst = reg_word(REG_GEAR_BASE);
  localparam logic [REG_WORD_W-1:0] GearLast = GearFirst + REG_WORD_W'(GearWords - 1);

  typedef logic [APB_DATA_W-1:0] word_t;

  // The gear index is taken straight from the address bits, so the table
  // must start on a boundary of its own size.
  if (int'(GearFirst) % GearWords != 0 || GearsPerSched != GEAR_COUNT) begin : g_gear_map_check
    $error("gear table must be aligned and hold GEAR_COUNT words per schedule");
  end

  logic [SchedW-1:0] sched_index;
  logic [GEAR_IDX_W-1:0] gear_index;
  logic gear_hit;

  assign gear_hit = word >= GearFirst && word <= GearLast;
  assign sched_index = word[GEAR_IDX_W+:SchedW];
  assign gear_index = word[0+:GEAR_IDX_W];

  // Register fields to words
  function automatic word_t leak_word(input logic [SHIFT_W-1:0] shift,
                                      input logic [LEAK_INTERVAL_W-1:0] interval);
    word_t w = '0;
    w[LEAK_SHIFT_LSB+:SHIFT_W] = shift;
    w[LEAK_INTERVAL_LSB+:LEAK_INTERVAL_W] = interval;
    return w;
  endfunction

  function automatic word_t gear_word(input gear_t g);
    word_t w = '0;
    w[GEAR_SHIFT_LSB+:SHIFT_W]  = g.shift;
    w[GEAR_SHIFT2_LSB+:SHIFT_W] = g.shift2;
    w[GEAR_DWELL_LSB+:DWELL_W]  = g.dwell;
    return w;
  endfunction

  function automatic manual_cfg_t word_manual(input word_t w);
    manual_cfg_t m;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      m.mode[l] = loop_mode_e'(w[MANUAL_MODE_LOOP_W*l+:MANUAL_MODE_LOOP_W]);
    end
    m.gear = w[MANUAL_MODE_GEAR_LSB+:GEAR_IDX_W];
    return m;
  endfunction

  function automatic word_t manual_word(input manual_cfg_t m);
    word_t w = '0;
    for (int l = 0; l < NUM_LOOPS; l++) begin
      w[MANUAL_MODE_LOOP_W*l+:MANUAL_MODE_LOOP_W] = m.mode[l];
    end
    w[MANUAL_MODE_GEAR_LSB+:GEAR_IDX_W] = m.gear;
    return w;
  endfunction

  // Register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b1;
      soft_reset <= 1'b0;
      manual <= 1'b0;
      freeze <= '0;
      manual_cfg <= '0;

      ec_cfg.bulk_delay <= EC_BULK_DEF;
      ec_cfg.leak_shift <= LEAK_SHIFT_DEF;
      ec_cfg.leak_interval <= LEAK_INTERVAL_DEF;
      ec_cfg.tail_k1 <= '0;
      ec_cfg.tail_k2 <= '0;
      ec_cfg.tail_add <= 1'b0;

      ffe_cfg.main_pos <= FFE_MAIN_POS_DEF;
      ffe_cfg.main_value <= FFE_MAIN_VALUE_DEF;
      ffe_cfg.leak_shift <= LEAK_SHIFT_DEF;
      ffe_cfg.leak_interval <= LEAK_INTERVAL_DEF;

      dfe_cfg.slicer_level <= SLICER_LEVEL_DEF;
      dfe_cfg.large_err_thresh <= LARGE_ERR_DEF;
      dfe_cfg.leak_shift <= LEAK_SHIFT_DEF;
      dfe_cfg.leak_interval <= LEAK_INTERVAL_DEF;

      fe_cfg.agc_target <= AGC_TARGET_DEF;
      fe_cfg.agc_gain_init <= AGC_GAIN_INIT_DEF;
      fe_cfg.agc_force_en <= 1'b0;
      fe_cfg.agc_force_gain <= AGC_GAIN_INIT_DEF;

      tr_cfg.force_en <= 1'b0;
      tr_cfg.force_code <= '0;
      tr_cfg.hysteresis <= TR_HYST_DEF;
      tr_cfg.dead_band <= TR_DEAD_BAND_DEF;
      tr_cfg.freq_limit <= TR_FREQ_LIMIT_DEF;
      tr_cfg.search_dwell <= TR_SEARCH_DWELL_DEF;

      for (int s = 0; s < NUM_SCHED; s++) begin
        seq_cfg.gears[s] <= gear_defaults(sched_e'(s));
      end
      seq_cfg.win_timeout_echo <= TIMEOUT_ECHO_DEF;
      seq_cfg.win_timeout_acq <= TIMEOUT_ACQ_DEF;
      seq_cfg.win_timeout_qualify <= TIMEOUT_QUALIFY_DEF;
      seq_cfg.mse_shift <= MSE_SHIFT_DEF;
      seq_cfg.dd_thresh <= DD_THRESH_DEF;
      seq_cfg.qual_thresh <= QUAL_THRESH_DEF;
      seq_cfg.qual_time <= QUAL_TIME_DEF;
      seq_cfg.loss_thresh <= LOSS_THRESH_DEF;
      seq_cfg.loss_time <= LOSS_TIME_DEF;
      seq_cfg.level_min <= LEVEL_MIN_DEF;
      seq_cfg.far_end_thresh <= FAR_END_THRESH_DEF;
    end else if (write_strobe) begin
      if (gear_hit) begin
        seq_cfg.gears[sched_index][gear_index].shift  <= wdata[GEAR_SHIFT_LSB+:SHIFT_W];
        seq_cfg.gears[sched_index][gear_index].shift2 <= wdata[GEAR_SHIFT2_LSB+:SHIFT_W];
        seq_cfg.gears[sched_index][gear_index].dwell  <= wdata[GEAR_DWELL_LSB+:DWELL_W];
      end

      case (word)
        reg_word(
            REG_CTRL
        ): begin
          enable <= wdata[CTRL_ENABLE];
          soft_reset <= wdata[CTRL_SOFT_RESET];
          manual <= wdata[CTRL_MANUAL];
        end
        reg_word(REG_FREEZE): freeze <= wdata[NUM_LOOPS-1:0];
        reg_word(
            REG_FORCE_PI
        ): begin
          tr_cfg.force_en   <= wdata[FORCE_ENABLE];
          tr_cfg.force_code <= wdata[FORCE_PI_CODE_LSB+:PI_W];
        end
        reg_word(
            REG_FORCE_AGC
        ): begin
          fe_cfg.agc_force_en   <= wdata[FORCE_ENABLE];
          fe_cfg.agc_force_gain <= wdata[FORCE_AGC_GAIN_LSB+:AGC_GAIN_W];
        end
        reg_word(REG_MANUAL_MODE): manual_cfg <= word_manual(wdata);
        reg_word(REG_EC_CFG): ec_cfg.bulk_delay <= wdata[EC_CFG_BULK_LSB+:EC_BULK_W];
        reg_word(
            REG_EC_LEAK
        ): begin
          ec_cfg.leak_shift <= wdata[LEAK_SHIFT_LSB+:SHIFT_W];
          ec_cfg.leak_interval <= wdata[LEAK_INTERVAL_LSB+:LEAK_INTERVAL_W];
        end
        reg_word(
            REG_EC_TAIL
        ): begin
          ec_cfg.tail_k1  <= wdata[EC_TAIL_K1_LSB+:EC_TAIL_K1_W];
          ec_cfg.tail_k2  <= wdata[EC_TAIL_K2_LSB+:EC_TAIL_K2_W];
          ec_cfg.tail_add <= wdata[EC_TAIL_ADD];
        end
        reg_word(
            REG_FFE_CFG
        ): begin
          ffe_cfg.main_value <= wdata[FFE_CFG_MAIN_VALUE_LSB+:FFE_COEF_W];
          ffe_cfg.main_pos   <= wdata[FFE_CFG_MAIN_POS_LSB+:FFE_POS_W];
        end
        reg_word(
            REG_FFE_LEAK
        ): begin
          ffe_cfg.leak_shift <= wdata[LEAK_SHIFT_LSB+:SHIFT_W];
          ffe_cfg.leak_interval <= wdata[LEAK_INTERVAL_LSB+:LEAK_INTERVAL_W];
        end
        reg_word(
            REG_DFE_CFG
        ): begin
          dfe_cfg.slicer_level <= wdata[DFE_CFG_LEVEL_LSB+:LEVEL_W];
          dfe_cfg.large_err_thresh <= wdata[DFE_CFG_LARGE_ERR_LSB+:ERR_W-1];
        end
        reg_word(
            REG_DFE_LEAK
        ): begin
          dfe_cfg.leak_shift <= wdata[LEAK_SHIFT_LSB+:SHIFT_W];
          dfe_cfg.leak_interval <= wdata[LEAK_INTERVAL_LSB+:LEAK_INTERVAL_W];
        end
        reg_word(
            REG_AGC_CFG
        ): begin
          fe_cfg.agc_target <= wdata[AGC_CFG_TARGET_LSB+:X_W-1];
          fe_cfg.agc_gain_init <= wdata[AGC_CFG_GAIN_INIT_LSB+:AGC_GAIN_W];
        end
        reg_word(
            REG_TR_CFG
        ): begin
          tr_cfg.hysteresis <= wdata[TR_CFG_HYST_LSB+:PI_W];
          tr_cfg.dead_band <= wdata[TR_CFG_DEAD_BAND_LSB+:TR_DEAD_BAND_W];
          tr_cfg.freq_limit <= wdata[TR_CFG_FREQ_LIMIT_LSB+:TR_FREQ_LIMIT_W];
          tr_cfg.search_dwell <= wdata[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W];
        end
        reg_word(REG_SEQ_TIMEOUT_ECHO): seq_cfg.win_timeout_echo <= wdata[DWELL_W-1:0];
        reg_word(REG_SEQ_TIMEOUT_ACQ): seq_cfg.win_timeout_acq <= wdata[DWELL_W-1:0];
        reg_word(REG_SEQ_TIMEOUT_QUALIFY): seq_cfg.win_timeout_qualify <= wdata[DWELL_W-1:0];
        reg_word(REG_MSE_CFG): seq_cfg.mse_shift <= wdata[MSE_SHIFT_W-1:0];
        reg_word(REG_DD_THRESH): seq_cfg.dd_thresh <= wdata[MSE_W-1:0];
        reg_word(REG_QUAL_THRESH): seq_cfg.qual_thresh <= wdata[MSE_W-1:0];
        reg_word(REG_QUAL_TIME): seq_cfg.qual_time <= wdata[DWELL_W-1:0];
        reg_word(REG_LOSS_THRESH): seq_cfg.loss_thresh <= wdata[MSE_W-1:0];
        reg_word(REG_LOSS_TIME): seq_cfg.loss_time <= wdata[DWELL_W-1:0];
        reg_word(REG_LEVEL_MIN): seq_cfg.level_min <= wdata[Z_W-2:0];
        reg_word(REG_FAR_END_THRESH): seq_cfg.far_end_thresh <= wdata[MSE_W-1:0];
        default: ;
      endcase
    end
  end

  // Read mux, zero outside this block's addresses
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    case (word)
      reg_word(
          REG_CTRL
      ): begin
        rdata[CTRL_ENABLE] = enable;
        rdata[CTRL_SOFT_RESET] = soft_reset;
        rdata[CTRL_MANUAL] = manual;
      end
      reg_word(REG_FREEZE): rdata[NUM_LOOPS-1:0] = freeze;
      reg_word(
          REG_FORCE_PI
      ): begin
        rdata[FORCE_ENABLE] = tr_cfg.force_en;
        rdata[FORCE_PI_CODE_LSB+:PI_W] = tr_cfg.force_code;
      end
      reg_word(
          REG_FORCE_AGC
      ): begin
        rdata[FORCE_ENABLE] = fe_cfg.agc_force_en;
        rdata[FORCE_AGC_GAIN_LSB+:AGC_GAIN_W] = fe_cfg.agc_force_gain;
      end
      reg_word(REG_MANUAL_MODE): rdata = manual_word(manual_cfg);
      reg_word(REG_EC_CFG): rdata[EC_CFG_BULK_LSB+:EC_BULK_W] = ec_cfg.bulk_delay;
      reg_word(REG_EC_LEAK): rdata = leak_word(ec_cfg.leak_shift, ec_cfg.leak_interval);
      reg_word(
          REG_EC_TAIL
      ): begin
        rdata[EC_TAIL_K1_LSB+:EC_TAIL_K1_W] = ec_cfg.tail_k1;
        rdata[EC_TAIL_K2_LSB+:EC_TAIL_K2_W] = ec_cfg.tail_k2;
        rdata[EC_TAIL_ADD] = ec_cfg.tail_add;
      end
      reg_word(
          REG_FFE_CFG
      ): begin
        rdata[FFE_CFG_MAIN_VALUE_LSB+:FFE_COEF_W] = ffe_cfg.main_value;
        rdata[FFE_CFG_MAIN_POS_LSB+:FFE_POS_W] = ffe_cfg.main_pos;
      end
      reg_word(REG_FFE_LEAK): rdata = leak_word(ffe_cfg.leak_shift, ffe_cfg.leak_interval);
      reg_word(
          REG_DFE_CFG
      ): begin
        rdata[DFE_CFG_LEVEL_LSB+:LEVEL_W] = dfe_cfg.slicer_level;
        rdata[DFE_CFG_LARGE_ERR_LSB+:ERR_W-1] = dfe_cfg.large_err_thresh;
      end
      reg_word(REG_DFE_LEAK): rdata = leak_word(dfe_cfg.leak_shift, dfe_cfg.leak_interval);
      reg_word(
          REG_AGC_CFG
      ): begin
        rdata[AGC_CFG_TARGET_LSB+:X_W-1] = fe_cfg.agc_target;
        rdata[AGC_CFG_GAIN_INIT_LSB+:AGC_GAIN_W] = fe_cfg.agc_gain_init;
      end
      reg_word(
          REG_TR_CFG
      ): begin
        rdata[TR_CFG_HYST_LSB+:PI_W] = tr_cfg.hysteresis;
        rdata[TR_CFG_DEAD_BAND_LSB+:TR_DEAD_BAND_W] = tr_cfg.dead_band;
        rdata[TR_CFG_FREQ_LIMIT_LSB+:TR_FREQ_LIMIT_W] = tr_cfg.freq_limit;
        rdata[TR_CFG_SEARCH_DWELL_LSB+:TR_SEARCH_DWELL_W] = tr_cfg.search_dwell;
      end
      reg_word(REG_SEQ_TIMEOUT_ECHO): rdata[DWELL_W-1:0] = seq_cfg.win_timeout_echo;
      reg_word(REG_SEQ_TIMEOUT_ACQ): rdata[DWELL_W-1:0] = seq_cfg.win_timeout_acq;
      reg_word(REG_SEQ_TIMEOUT_QUALIFY): rdata[DWELL_W-1:0] = seq_cfg.win_timeout_qualify;
      reg_word(REG_MSE_CFG): rdata[MSE_SHIFT_W-1:0] = seq_cfg.mse_shift;
      reg_word(REG_DD_THRESH): rdata[MSE_W-1:0] = seq_cfg.dd_thresh;
      reg_word(REG_QUAL_THRESH): rdata[MSE_W-1:0] = seq_cfg.qual_thresh;
      reg_word(REG_QUAL_TIME): rdata[DWELL_W-1:0] = seq_cfg.qual_time;
      reg_word(REG_LOSS_THRESH): rdata[MSE_W-1:0] = seq_cfg.loss_thresh;
      reg_word(REG_LOSS_TIME): rdata[DWELL_W-1:0] = seq_cfg.loss_time;
      reg_word(REG_LEVEL_MIN): rdata[Z_W-2:0] = seq_cfg.level_min;
      reg_word(REG_FAR_END_THRESH): rdata[MSE_W-1:0] = seq_cfg.far_end_thresh;
      default: begin
        hit = gear_hit;
        if (gear_hit) begin
          rdata = gear_word(seq_cfg.gears[sched_index][gear_index]);
        end
      end
    endcase
  end

endmodule

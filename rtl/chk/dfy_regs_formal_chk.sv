// Register bank forces, unit pulses and counters, the simulation side of its proof
module dfy_regs_formal_chk
  import dfy_pkg::*;
#(
    parameter int unsigned EC_TAP_COUNT  = EC_TAPS,
    parameter int unsigned FFE_TAP_COUNT = FFE_TAPS,
    parameter int unsigned DFE_TAP_COUNT = DFE_TAPS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [APB_ADDR_W-1:0]             paddr,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic [APB_DATA_W-1:0]             pwdata,
    input logic [APB_DATA_W-1:0]             prdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              dsp_rst_n,
    input logic [      PI_W-1:0]             pi_code,
    input logic [SNAP_SEQ_W-1:0]             snap_seq,
    input logic [   LOOP_TR-1:0]             force_valid,
    input logic [COEF_IDX_W-1:0]             force_index,
    input logic [   LOOP_TR-1:0][WORD_W-1:0] force_data,
    input logic                              snap_req,
    input logic                              retrain,
    input logic                              link_loss_event,
    input logic                              retrain_event,
    input logic                              adc_clip,
    input logic [   LOOP_TR-1:0]             sat_events,
    input logic                              tr_sat_event,
    input logic                              tx_illegal,
    input logic                              large_err,
    input logic                              slip_fwd,
    input logic                              slip_bwd,
    input logic [   NUM_CNT-1:0][ CNT_W-1:0] counts
);

  localparam logic [CNT_W-1:0] CountMax = '1;

  // Expected unit pulses from the completed transfer
  logic                  complete;
  logic                  good_write;
  logic [REG_WORD_W-1:0] word;
  logic [   LOOP_TR-1:0] expect_force;
  logic [COEF_IDX_W-1:0] expect_index;
  logic                  cmd_write;
  logic                  coef_force;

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
    if (in_window(
            word, reg_word(REG_EC_COEF_BASE), REG_WORD_W'(EC_TAP_COUNT)
        ) || word == reg_word(
            REG_EC_COEF_BASE
        ) + REG_WORD_W'(EC_TAIL_INDEX)) begin
      expect_force[LOOP_EC] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_EC_COEF_BASE));
    end
    if (in_window(word, reg_word(REG_FFE_COEF_BASE), REG_WORD_W'(FFE_TAP_COUNT))) begin
      expect_force[LOOP_FFE] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_FFE_COEF_BASE));
    end
    if (in_window(word, reg_word(REG_DFE_COEF_BASE), REG_WORD_W'(DFE_TAP_COUNT))) begin
      expect_force[LOOP_DFE] = 1'b1;
      expect_index = COEF_IDX_W'(word - reg_word(REG_DFE_COEF_BASE));
    end
    expect_force[LOOP_AGC] = word == reg_word(REG_AGC_GAIN);
    expect_force[LOOP_OFS] = word == reg_word(REG_OFFSET);
    expect_force[LOOP_BW]  = word == reg_word(REG_BW) || word == reg_word(REG_BW_TRAIN);
    if (word == reg_word(REG_BW_TRAIN)) expect_index = COEF_IDX_W'(1);
  end

  assign cmd_write  = good_write && word == reg_word(REG_CMD);
  assign coef_force = force_valid[LOOP_EC] || force_valid[LOOP_FFE] || force_valid[LOOP_DFE];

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

  // Soft reset as software wrote it
  logic soft_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_reset <= 1'b0;
    end else if (complete && pwrite && word == reg_word(REG_CTRL)) begin
      soft_reset <= pwdata[CTRL_SOFT_RESET];
    end
  end

  // A force reaches exactly the addressed coefficient, once, with the written word
  a_force_addressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      force_valid == (good_write ? expect_force : '0))
  else $error("force_valid %b, expected %b", force_valid, good_write ? expect_force : '0);

  a_force_index :
  assert property (@(posedge clk) disable iff (!rst_n) coef_force |-> force_index == expect_index);

  for (genvar loop = 0; loop < LOOP_TR; loop++) begin : g_force_data
    a_force_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        force_valid[loop] |-> force_data[loop] == pwdata);
  end

  a_force_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) force_valid != '0 |=> force_valid == '0);

  a_snapshot_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_req == (cmd_write && pwdata[CMD_SNAPSHOT]));

  a_retrain_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      retrain == (cmd_write && pwdata[CMD_RETRAIN]));

  // The soft reset still covers the access phase of the clearing write
  a_soft_reset_span :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_rst_n == !soft_reset);

  // A unit access is refused exactly in soft reset, reads 0 and sends nothing
  a_soft_reset_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && needs_unit |-> pslverr == soft_reset);

  a_soft_reset_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && needs_unit && soft_reset |-> prdata == '0);

  a_soft_reset_no_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |=> $stable(snap_seq));

  // The bank's own registers are served in soft reset too
  logic plain_cmd_write;
  logic id_read;
  logic pi_code_read;

  assign plain_cmd_write = complete && pwrite && word == reg_word(REG_CMD) && !needs_unit;
  assign id_read = complete && !pwrite && word == reg_word(REG_ID);
  assign pi_code_read = complete && !pwrite && word == reg_word(REG_PI_CODE);

  a_cmd_plain_served :
  assert property (@(posedge clk) disable iff (!rst_n) plain_cmd_write |-> !pslverr);

  a_id_served :
  assert property (@(posedge clk) disable iff (!rst_n) id_read |-> !pslverr && prdata == ID_VALUE);

  a_pi_code_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_code_read |-> !pslverr && prdata == APB_DATA_W'(pi_code));

  // Counter model, a clear wins over an event of the same cycle
  logic [NUM_CNT-1:0] events;
  logic [NUM_CNT-1:0] clear;
  logic [NUM_CNT-1:0][CNT_W-1:0] model;
  logic [REG_WORD_W-1:0] count_offset;

  always_comb begin
    events = '0;
    events[CNT_LINK_LOSS] = link_loss_event;
    events[CNT_RETRAIN] = retrain_event;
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

  assign count_offset = word - reg_word(REG_CNT_BASE);

  a_counts_model :
  assert property (@(posedge clk) disable iff (!rst_n) counts == model);

  a_count_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && !pwrite && count_offset < REG_WORD_W'(NUM_CNT) |->
      !pslverr && prdata == APB_DATA_W'(model[count_offset]));

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n) (clear & events) != '0);
  c_force_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && expect_force != '0 && pslverr);
  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) complete && !pwrite && needs_unit && pslverr);

endmodule

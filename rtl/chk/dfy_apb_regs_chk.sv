// Assertions for the APB register bank
module dfy_apb_regs_chk
  import dfy_pkg::*;
#(
    parameter int unsigned EC_TAP_COUNT  = EC_TAPS,
    parameter int unsigned FFE_TAP_COUNT = FFE_TAPS,
    parameter int unsigned DFE_TAP_COUNT = DFE_TAPS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [APB_ADDR_W-1:0]            paddr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic [APB_DATA_W-1:0]            pwdata,
    input logic [APB_DATA_W-1:0]            prdata,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             irq,
    input logic                             dsp_rst_n,
    input logic                             soft_reset,
    input logic [   LOOP_TR-1:0]            force_valid,
    input logic [COEF_IDX_W-1:0]            force_index,
    input logic                             snap_req,
    input logic                             retrain,
    input logic [COEF_IDX_W-1:0]            ec_read_index,
    input logic [COEF_IDX_W-1:0]            ffe_read_index,
    input logic [COEF_IDX_W-1:0]            dfe_read_index,
    input logic [SNAP_SEQ_W-1:0]            snap_seq,
    input logic [   NUM_CNT-1:0][CNT_W-1:0] counts,
    input logic [   NUM_CNT-1:0]            count_clear,
    input logic [     IRQ_W-1:0]            irq_status,
    input logic [     IRQ_W-1:0]            irq_enable,
    input logic [     IRQ_W-1:0]            irq_events,
    input logic [     IRQ_W-1:0]            irq_clear,
    input logic [    FAIL_W-1:0]            train_fail,
    input logic [    FAIL_W-1:0]            fail_events,
    input logic [    FAIL_W-1:0]            fail_clear
);

  localparam logic [CNT_W-1:0] CountMax = '1;

  logic unit_pulse;
  assign unit_pulse = |force_valid || snap_req || retrain;

  // APB slave side
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_only_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_read_data_only_on_completion :
  assert property (@(posedge clk) !pready |-> prdata == '0);

  a_error_reads_zero :
  assert property (@(posedge clk) pslverr |-> prdata == '0);

  a_no_wait_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable |=> !(psel && penable) || pready);

  a_one_wait_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown(
      pslverr
  ) && !$isunknown(
      prdata
  ));

  // APB master side, so that a broken bus model is caught here
  a_master_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_master_holds_request :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  // Soft reset and the unit controls
  a_dsp_reset :
  assert property (@(posedge clk) dsp_rst_n == (rst_n && !soft_reset));

  a_nothing_into_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |-> !unit_pulse);

  a_pulse_on_good_write :
  assert property (@(posedge clk) disable iff (!rst_n) unit_pulse |-> pready && !pslverr && pwrite);

  a_one_force_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(force_valid));

  a_ec_force_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    force_valid[LOOP_EC] |-> force_index < COEF_IDX_W'(EC_TAP_COUNT) ||
      force_index == COEF_IDX_W'(EC_TAIL_INDEX));

  a_ffe_force_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    force_valid[LOOP_FFE] |-> force_index < COEF_IDX_W'(FFE_TAP_COUNT));

  a_dfe_force_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    force_valid[LOOP_DFE] |-> force_index < COEF_IDX_W'(DFE_TAP_COUNT));

  a_read_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ec_read_index < COEF_IDX_W'(EC_TAP_COUNT) || ec_read_index == COEF_IDX_W'(EC_TAIL_INDEX)) &&
      ffe_read_index < COEF_IDX_W'(FFE_TAP_COUNT) &&
      dfe_read_index < COEF_IDX_W'(DFE_TAP_COUNT));

  a_snapshot_counted :
  assert property (@(posedge clk) disable iff (!rst_n) snap_req |=> snap_seq == $past(
      snap_seq
  ) + 1'b1);

  a_snapshot_count_still :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_req |=> $stable(snap_seq));

  // Counters saturate and never wrap
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_count
    a_holds_at_max :
    assert property (@(posedge clk) disable iff (!rst_n)
      counts[i] == CountMax && !count_clear[i] |=> counts[i] == CountMax);

    a_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n) !count_clear[i] |=> counts[i] == $past(
        counts[i]
    ) || counts[i] == $past(
        counts[i]
    ) + 1'b1);

    a_clear_wins :
    assert property (@(posedge clk) disable iff (!rst_n) count_clear[i] |=> counts[i] == '0);
  end

  // Write one to clear, a new event wins
  for (genvar i = 0; i < IRQ_W; i++) begin : g_irq
    a_event_sets :
    assert property (@(posedge clk) disable iff (!rst_n) irq_events[i] |=> irq_status[i]);

    a_clear_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_clear[i] && !irq_events[i] |=> !irq_status[i]);

    a_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
      !irq_clear[i] && !irq_events[i] |=> irq_status[i] == $past(
        irq_status[i]
    ));
  end

  for (genvar i = 0; i < FAIL_W; i++) begin : g_fail
    a_event_sets :
    assert property (@(posedge clk) disable iff (!rst_n) fail_events[i] |=> train_fail[i]);

    a_clear_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      fail_clear[i] && !fail_events[i] |=> !train_fail[i]);

    a_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
      !fail_clear[i] && !fail_events[i] |=> train_fail[i] == $past(
        train_fail[i]
    ));
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule

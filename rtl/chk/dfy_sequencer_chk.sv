// Invariants of the start-up sequencer
module dfy_sequencer_chk
  import dfy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input ctrl_t                      ctrl,
    input seq_state_e                 state,
    input logic                       role_q,
    input logic                       tx_active,
    input logic                       far_present,
    input logic                       rx_valid,
    input logic                       link_ok,
    input logic                       err_valid,
    input logic       [          2:0] occupancy,
    input logic                       buffer_full,
    input logic       [    MSE_W-1:0] mse,
    input logic                       mse_overflow,
    input logic                       level_overflow,
    input logic                       energy_overflow,
    input logic       [   FAIL_W-1:0] fail_event,
    input logic                       retrain_event,
    input logic                       link_loss_event,
    input logic                       cold_start,
    input logic                       clear_int,
    input logic       [NUM_LOOPS-1:0] loop_restart,
    input loop_mode_e [NUM_LOOPS-1:0] modes
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned FAR_OVERLAP_CYCLES = 2 * TX_ACTIVE_WINDOW;
  localparam int unsigned OVERLAP_W = $clog2(FAR_OVERLAP_CYCLES + 1);

  // Outputs low in reset and outside the link-up states
  a_reset_outputs_low :
  assert property (@(posedge clk) !rst_n |=> !rx_valid && !link_ok);

  a_rx_valid_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid |-> state inside {SEQ_LINK_UP, SEQ_MANUAL});

  a_link_ok_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ok |-> state inside {SEQ_LINK_UP, SEQ_MANUAL});

  a_link_up_is_link_ok :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP |-> link_ok);

  // Elastic buffer
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy < 3'(DEPTH));

  a_buffer_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> $past(
      occupancy != '0 || err_valid
  ));

  a_buffer_full_stops :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_full |=> !rx_valid && occupancy == '0);

  c_loss_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_LINK_UP && buffer_full ##1 state == SEQ_LOSS);

  // Estimators saturate instead of wrapping
  a_mse_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !mse_overflow && !level_overflow && !energy_overflow);

  a_mse_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mse));

  // Legal states and events
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {SEQ_IDLE, SEQ_WAIT, SEQ_ECHO_TRAIN, SEQ_ACQ_BLIND, SEQ_ACQ_DD, SEQ_SEARCH,
                    SEQ_HOLDOVER, SEQ_RESUME, SEQ_QUALIFY, SEQ_LINK_UP, SEQ_LOSS, SEQ_MANUAL});

  a_fail_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fail_event));

  a_loss_modes_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {SEQ_IDLE, SEQ_LOSS} |-> modes == {NUM_LOOPS{MODE_HOLD}});

  // Every retrain reaches a defined state
  a_retrain_to_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retrain_event || fail_event != '0) |-> state == SEQ_WAIT);

  a_loss_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_LOSS |=> state inside {SEQ_WAIT, SEQ_IDLE, SEQ_MANUAL});

  a_loss_event_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_loss_event |-> state inside {SEQ_LOSS, SEQ_MANUAL});

  // Restarts come with the entry into WAIT, the echo taps clear only on a cold start
  a_restart_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) loop_restart != '0 |-> state == SEQ_WAIT);

  a_echo_restart_cold :
  assert property (@(posedge clk) disable iff (!rst_n) loop_restart[LOOP_EC] |-> cold_start);

  // Master WAIT after a retrain
  // A retrain or failure marks its first WAIT cycle with retrain_event or fail_event. From then on the
  // master may take tx_active as window 1 only after a WAIT cycle with tx_active low. A start from IDLE
  // or MANUAL is armed at once.
  logic retrain_start;
  logic wait_armed;
  logic wait_retrained;
  logic wait_held;
  logic wait_go;

  assign retrain_start = state == SEQ_WAIT && (retrain_event || fail_event != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_armed <= 1'b0;
    end else if (state != SEQ_WAIT) begin
      wait_armed <= state inside {SEQ_IDLE, SEQ_MANUAL};
    end else if (retrain_start) begin
      wait_armed <= !tx_active;
    end else if (!tx_active) begin
      wait_armed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state != SEQ_WAIT) begin
      wait_retrained <= 1'b0;
    end else if (retrain_start) begin
      wait_retrained <= 1'b1;
    end
  end

  assign wait_held = state == SEQ_WAIT && role_q && tx_active && ctrl.enable && !ctrl.manual &&
      (retrain_start || !wait_armed);
  assign wait_go = state == SEQ_WAIT && role_q && tx_active && ctrl.enable && !ctrl.manual &&
      !ctrl.retrain && !retrain_start && wait_armed;

  a_wait_unarmed_holds :
  assert property (@(posedge clk) disable iff (!rst_n) wait_held |=> state != SEQ_ECHO_TRAIN);

  a_wait_armed_starts :
  assert property (@(posedge clk) disable iff (!rst_n) wait_go |=> state == SEQ_ECHO_TRAIN);

  c_wait_unarmed_holds :
  cover property (@(posedge clk) disable iff (!rst_n) wait_held && !retrain_start);

  c_wait_armed_after_retrain :
  cover property (@(posedge clk) disable iff (!rst_n)
      wait_go && wait_retrained ##1 state == SEQ_ECHO_TRAIN);

  // Window-1 far end over our own transmitter
  // Window 1 is the master's ECHO_TRAIN entered from WAIT. The 64th cycle in a row with far_present
  // and tx_active decides, so window 1 ends as FAR_END_IN_ECHO at the edge after that cycle and never
  // at another edge.
  localparam logic [OVERLAP_W-1:0] OVERLAP_LAST = OVERLAP_W'(FAR_OVERLAP_CYCLES);

  logic                 window1;
  logic [OVERLAP_W-1:0] overlap_before;
  logic [OVERLAP_W-1:0] overlap_run;
  logic                 overlap_now;
  logic                 far_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window1 <= 1'b0;
    end else if (state != SEQ_ECHO_TRAIN) begin
      window1 <= state == SEQ_WAIT;
    end
  end

  assign overlap_now = state == SEQ_ECHO_TRAIN && window1 && far_present && tx_active;
  assign far_fail = state == SEQ_WAIT && fail_event == FAIL_W'(1 << FAIL_FAR_END_IN_ECHO);

  always_comb begin
    overlap_run = '0;
    if (overlap_now)
      overlap_run = overlap_before == OVERLAP_LAST ? OVERLAP_LAST : overlap_before + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overlap_before <= '0;
    end else begin
      overlap_before <= overlap_run;
    end
  end

  a_far_overlap_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      overlap_run == OVERLAP_LAST && ctrl.enable && !ctrl.manual |=> far_fail);

  a_far_overlap_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN && window1 && overlap_run != OVERLAP_LAST
      |=> !fail_event[FAIL_FAR_END_IN_ECHO]);

  c_far_overlap_fails :
  cover property (@(posedge clk) disable iff (!rst_n) overlap_run == OVERLAP_LAST ##1 far_fail);

  c_far_overlap_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap_before != '0 && !overlap_now && state == SEQ_ECHO_TRAIN);

  // Frequency integrator clears
  // clear_int pulses in the first cycle of the master's window-3 ECHO_TRAIN, the only way into
  // ECHO_TRAIN from ACQ_DD, and with every ACQ_TIMEOUT of either role, in the cycle that reports it
  seq_state_e state_before;
  logic       state_was_acq_dd;
  logic       acq_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) state_before <= SEQ_IDLE;
    else state_before <= state;
  end

  assign state_was_acq_dd = state_before == SEQ_ACQ_DD;
  assign acq_timeout = fail_event[FAIL_ACQ_TIMEOUT];

  a_clear_int_window3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN && state_was_acq_dd |-> clear_int);

  a_clear_int_acq_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) acq_timeout |-> clear_int);

  a_clear_int_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_int |-> (state == SEQ_ECHO_TRAIN && state_was_acq_dd) || acq_timeout);

  c_clear_int_acq_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) acq_timeout && clear_int);

endmodule

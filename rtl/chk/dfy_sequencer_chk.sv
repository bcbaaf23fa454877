// Invariants of the start-up sequencer
module dfy_sequencer_chk
  import dfy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input seq_state_e                 state,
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
    input logic       [NUM_LOOPS-1:0] loop_restart,
    input loop_mode_e [NUM_LOOPS-1:0] modes
);

  localparam int unsigned DEPTH = 4;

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

endmodule

// Invariants of the start-up sequencer
module dfy_sequencer_chk
  import dfy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input ctrl_t                      ctrl,
    input logic       [    MSE_W-1:0] dd_thresh,
    input logic       [    MSE_W-1:0] qual_thresh,
    input logic       [    MSE_W-1:0] loss_thresh,
    input logic       [      Z_W-2:0] level_min,
    input logic       [          3:0] mse_shift,
    input logic       [    MSE_W-1:0] far_end_thresh,
    input seq_state_e                 state,
    input logic                       role_q,
    input sym_t                       tx_symbol,
    input logic                       tx_active,
    input logic                       tx_settled,
    input logic                       echo_fed,
    input logic       [    MSE_W-1:0] energy,
    input logic                       far_present,
    input logic                       rx_valid,
    input logic                       link_ok,
    input logic                       err_valid,
    input logic       [          2:0] occupancy,
    input logic                       buffer_full,
    input logic       [    MSE_W-1:0] mse,
    input logic       [      Z_W-2:0] level,
    input logic                       mse_preset,
    input logic                       mse_below_dd,
    input logic                       mse_below_qual,
    input logic                       loss_condition,
    input logic                       echo_quiet,
    input logic                       link_up_event,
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
  localparam int unsigned TIME_W = DWELL_W + DWELL_UNIT_LOG2;
  localparam logic [MSE_W-1:0] MSE_MAX = '1;
  localparam int unsigned PRESET_AGE_MAX = 7;
  localparam int unsigned PRESET_AGE_MIN_EXIT = 5;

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

  seq_state_e state_before;

  always_ff @(posedge clk) begin
    if (!rst_n) state_before <= SEQ_IDLE;
    else state_before <= state;
  end

  // MSE flags after a preset
  // The flags of cycle t come from the MSE of cycle t-1, and from the preset value when mse_preset was
  // high in cycle t-1 or t-2, where the estimator output still lags the preset. No flag can therefore be
  // high in the three cycles after a preset, and an exit on the MSE comes at least five cycles after it.
  logic             reset_before;
  logic [      1:0] preset_before;
  logic [MSE_W-1:0] mse_before;
  logic [MSE_W-1:0] mse_seen;
  logic [  Z_W-2:0] level_before;
  logic [MSE_W-1:0] dd_thresh_before;
  logic [MSE_W-1:0] qual_thresh_before;
  logic [MSE_W-1:0] loss_thresh_before;
  logic [  Z_W-2:0] level_min_before;
  logic [      2:0] preset_age;

  always_ff @(posedge clk) begin
    reset_before <= !rst_n;
    preset_before <= {preset_before[0], mse_preset && rst_n};
    mse_before <= mse;
    level_before <= level;
    dd_thresh_before <= dd_thresh;
    qual_thresh_before <= qual_thresh;
    loss_thresh_before <= loss_thresh;
    level_min_before <= level_min;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preset_age <= 3'(PRESET_AGE_MAX);
    end else if (mse_preset) begin
      preset_age <= 3'd1;
    end else if (preset_age != 3'(PRESET_AGE_MAX)) begin
      preset_age <= preset_age + 3'd1;
    end
  end

  assign mse_seen = (preset_before != '0) ? MSE_MAX : mse_before;

  a_mse_flags_follow_preset :
  assert property (@(posedge clk) disable iff (!rst_n || reset_before)
      mse_below_dd == (mse_seen < dd_thresh_before) &&
      mse_below_qual == ((mse_seen < qual_thresh_before) && (level_before >= level_min_before)) &&
      loss_condition == ((mse_seen > loss_thresh_before) || (level_before < level_min_before)));

  a_mse_flags_low_after_preset :
  assert property (@(posedge clk) disable iff (!rst_n)
      mse_preset |=> (!mse_below_dd && !mse_below_qual) [* 3]);

  a_acq_dd_after_decay :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ACQ_BLIND ##1 state == SEQ_ACQ_DD |-> preset_age >= 3'(PRESET_AGE_MIN_EXIT));

  a_link_up_after_decay :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up_event |-> preset_age >= 3'(PRESET_AGE_MIN_EXIT));

  // Cold start
  // Only a training start decides it: cold when no training has started since reset or the role sampled
  // now differs from the one sampled at the last training start. A manual entry does not count.
  logic training_started;
  logic train_valid;
  logic train_role;

  assign training_started = state == SEQ_WAIT &&
      (retrain_event || state_before inside {SEQ_IDLE, SEQ_MANUAL});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_valid <= 1'b0;
      train_role  <= 1'b0;
    end else if (training_started) begin
      train_valid <= 1'b1;
      train_role  <= role_q;
    end
  end

  a_cold_start_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      training_started |-> cold_start == (!train_valid || role_q != train_role));

  a_cold_start_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) cold_start |-> training_started);

  // Echo quiet hold-off
  // echo_quiet may only rise after 8 x 2^s cycles of one echo-training state with tx_active high and the
  // energy flag low. The flag of cycle t compares the energy of cycle t-1 with FAR_END_THRESH / 2.
  logic              energy_low;
  logic              energy_low_before;
  logic              active_before;
  logic [TIME_W-1:0] quiet_run;
  logic [TIME_W-1:0] quiet_run_before;
  logic [TIME_W-1:0] quiet_holdoff;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_low        <= 1'b0;
      energy_low_before <= 1'b0;
      active_before     <= 1'b0;
      quiet_run_before  <= '0;
    end else begin
      energy_low        <= energy < (far_end_thresh >> 1);
      energy_low_before <= energy_low;
      active_before     <= tx_active;
      quiet_run_before  <= quiet_run;
    end
  end

  assign quiet_holdoff = TIME_W'(8) << mse_shift;
  assign quiet_run = (state != state_before || !active_before || !energy_low_before) ? '0 :
      (quiet_run_before == '1) ? quiet_run_before : quiet_run_before + 1'b1;

  a_echo_quiet_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n || reset_before)
      !echo_quiet && quiet_run < quiet_holdoff |=> !echo_quiet);

  // Transmit density and echo_fed
  // We take the settle clear as an accumulator that reads 0 in the first cycle with tx_settled high, because
  // only then does the energy flag hold the old energy for exactly two cycles. The illegal code counts as
  // zero, as it does for tx_active.
  localparam int unsigned DENSITY_ACC_W = 24;
  localparam logic [DENSITY_ACC_W-1:0] DENSITY_NONZERO = DENSITY_ACC_W'(32);
  localparam logic [DENSITY_ACC_W-1:0] DENSITY_HALF = DENSITY_ACC_W'(16);
  localparam int unsigned DENSE_CYCLES = 128;
  localparam int unsigned DENSE_RUN_W = $clog2(DENSE_CYCLES + 1);
  localparam logic [DENSE_RUN_W-1:0] DENSE_RUN_FULL = DENSE_RUN_W'(DENSE_CYCLES);

  logic                     settled_before;
  logic                     settle_clear;
  logic [DENSITY_ACC_W-1:0] density_acc;
  logic [DENSITY_ACC_W-1:0] density_acc_now;
  logic [DENSITY_ACC_W-1:0] density_sample;
  logic [DENSITY_ACC_W-1:0] density_out;
  logic [  DENSE_RUN_W-1:0] dense_run;
  logic                     echo_fed_expected;

  assign settle_clear = tx_settled && !settled_before;
  assign density_acc_now = settle_clear ? '0 : density_acc;
  assign density_sample = (sym_to_int(tx_symbol) != 3'sd0) ? DENSITY_NONZERO : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_before <= 1'b0;
      density_acc    <= '0;
      density_out    <= '0;
    end else begin
      settled_before <= tx_settled;
      density_acc    <= density_acc_now - (density_acc_now >> mse_shift) + density_sample;
      density_out    <= density_acc_now >> mse_shift;
    end
  end

  // Cycles in a row above one half, up to the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n || density_out <= DENSITY_HALF) begin
      dense_run <= '0;
    end else if (dense_run != DENSE_RUN_FULL) begin
      dense_run <= dense_run + 1'b1;
    end
  end

  assign echo_fed_expected = dense_run == DENSE_RUN_FULL;

  // echo_quiet high in cycle t+1 after low in cycle t needs echo_fed in cycle t
  a_echo_quiet_needs_fed :
  assert property (@(posedge clk) disable iff (!rst_n || reset_before)
      !echo_quiet && !echo_fed_expected |=> !echo_quiet);

  a_echo_fed_model :
  assert property (@(posedge clk) disable iff (!rst_n) echo_fed == echo_fed_expected);

  logic echo_training;

  assign echo_training = state inside {SEQ_ECHO_TRAIN, SEQ_HOLDOVER};

  c_echo_fed_falls :
  cover property (@(posedge clk) disable iff (!rst_n)
      echo_fed_expected ##1 !echo_fed_expected && tx_active && echo_training);

  c_echo_quiet_held :
  cover property (@(posedge clk) disable iff (!rst_n || reset_before)
      echo_training && !echo_quiet && tx_active && energy_low && quiet_run >= quiet_holdoff &&
      !echo_fed_expected ##1 !echo_quiet);

  // Frequency integrator clears
  // clear_int pulses in the first cycle of the master's window-3 ECHO_TRAIN, the only way into
  // ECHO_TRAIN from ACQ_DD, and with every failure of either role, in the cycle that reports it
  logic state_was_acq_dd;
  logic failed;

  assign state_was_acq_dd = state_before == SEQ_ACQ_DD;
  assign failed = fail_event != '0;

  a_clear_int_window3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN && state_was_acq_dd |-> clear_int);

  a_clear_int_failure :
  assert property (@(posedge clk) disable iff (!rst_n) failed |-> clear_int);

  a_clear_int_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_int |-> (state == SEQ_ECHO_TRAIN && state_was_acq_dd) || failed);

  c_clear_int_acq_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_ACQ_TIMEOUT] && clear_int);

  c_clear_int_other_failure :
  cover property (@(posedge clk) disable iff (!rst_n)
      failed && !fail_event[FAIL_ACQ_TIMEOUT] && clear_int);

endmodule

// Cover points of the start-up sequencer
module dfy_sequencer_cov
  import dfy_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input ctrl_t                       ctrl,
    input logic       [     MSE_W-1:0] loss_thresh,
    input logic       [       Z_W-2:0] level_min,
    input seq_state_e                  state,
    input logic       [     MSE_W-1:0] mse,
    input logic       [       Z_W-2:0] level,
    input logic       [    FAIL_W-1:0] fail_event,
    input logic                        retrain_event,
    input logic                        cold_start,
    input loop_mode_e [ NUM_LOOPS-1:0] modes,
    input logic       [ NUM_LOOPS-1:0] loop_freeze,
    input logic       [GEAR_IDX_W-1:0] gears        [NUM_LOOPS],
    input logic                        err_valid,
    input sym_t                        err_decision
);

  localparam int unsigned RUN_LENGTH = 64;
  localparam int unsigned RUN_W = $clog2(RUN_LENGTH + 1);

  logic [NUM_LOOPS-1:0] active;
  logic                 trained_before;
  logic [    RUN_W-1:0] decision_run;
  sym_t                 decision_last;

  for (genvar loop = 0; loop < NUM_LOOPS; loop++) begin : g_active
    assign active[loop] = modes[loop] != MODE_HOLD && !loop_freeze[loop];
  end

  // A cold start after an earlier training is a role change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trained_before <= 1'b0;
    end else if (state == SEQ_WAIT) begin
      trained_before <= 1'b1;
    end
  end

  // Runs of one nonzero decision on the error bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_run  <= '0;
      decision_last <= SYM_ZERO;
    end else if (err_valid) begin
      decision_last <= err_decision;
      if (err_decision == SYM_ZERO || err_decision != decision_last) begin
        decision_run <= RUN_W'(err_decision != SYM_ZERO);
      end else if (decision_run != RUN_W'(RUN_LENGTH)) begin
        decision_run <= decision_run + RUN_W'(1);
      end
    end
  end

  // States
  c_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_IDLE);

  c_state_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_WAIT);

  c_state_echo_train :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ECHO_TRAIN);

  c_state_acq_blind :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_BLIND);

  c_state_acq_dd :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_DD);

  c_state_search :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_SEARCH);

  c_state_holdover :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_HOLDOVER);

  c_state_resume :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_RESUME);

  c_state_qualify :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_QUALIFY);

  c_state_link_up :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP);

  c_state_loss :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LOSS);

  c_state_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_MANUAL);

  // Transitions of the schedule
  c_idle_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_IDLE ##1 state == SEQ_WAIT);

  c_idle_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_IDLE ##1 state == SEQ_MANUAL);

  c_manual_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_MANUAL ##1 state == SEQ_WAIT);

  c_manual_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_MANUAL ##1 state == SEQ_IDLE);

  c_wait_to_echo_train :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_WAIT ##1 state == SEQ_ECHO_TRAIN);

  c_wait_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_WAIT ##1 state == SEQ_SEARCH);

  c_wait_to_acq_blind :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_WAIT ##1 state == SEQ_ACQ_BLIND);

  c_echo_train_to_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN ##1 state == SEQ_SEARCH);

  c_echo_train_to_qualify :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN ##1 state == SEQ_QUALIFY);

  c_echo_train_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN ##1 state == SEQ_WAIT);

  c_search_to_acq_blind :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_SEARCH ##1 state == SEQ_ACQ_BLIND);

  c_search_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_SEARCH ##1 state == SEQ_WAIT);

  c_acq_blind_to_acq_dd :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ACQ_BLIND ##1 state == SEQ_ACQ_DD);

  c_acq_blind_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_BLIND ##1 state == SEQ_WAIT);

  c_acq_dd_to_holdover :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ACQ_DD ##1 state == SEQ_HOLDOVER);

  c_acq_dd_to_echo_train :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ACQ_DD ##1 state == SEQ_ECHO_TRAIN);

  c_acq_dd_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_DD ##1 state == SEQ_WAIT);

  c_holdover_to_resume :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_HOLDOVER ##1 state == SEQ_RESUME);

  c_holdover_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_HOLDOVER ##1 state == SEQ_WAIT);

  c_resume_to_qualify :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_RESUME ##1 state == SEQ_QUALIFY);

  c_resume_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_RESUME ##1 state == SEQ_WAIT);

  c_qualify_to_link_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_QUALIFY ##1 state == SEQ_LINK_UP);

  c_qualify_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_QUALIFY ##1 state == SEQ_WAIT);

  c_link_up_to_loss :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP ##1 state == SEQ_LOSS);

  c_link_up_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP ##1 state == SEQ_WAIT);

  c_loss_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LOSS ##1 state == SEQ_WAIT);

  // Every loop adapting in each of its modes on each gear
  c_loop_ec_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRAIN} && gears[LOOP_EC] == GEAR_IDX_W'(0));

  c_loop_ec_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRAIN} && gears[LOOP_EC] == GEAR_IDX_W'(1));

  c_loop_ec_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRAIN} && gears[LOOP_EC] == GEAR_IDX_W'(2));

  c_loop_ec_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRAIN} && gears[LOOP_EC] == GEAR_IDX_W'(3));

  c_loop_ec_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_EC] == GEAR_IDX_W'(0));

  c_loop_ec_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_EC] == GEAR_IDX_W'(1));

  c_loop_ec_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_EC] == GEAR_IDX_W'(2));

  c_loop_ec_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_EC] && modes[LOOP_EC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_EC] == GEAR_IDX_W'(3));

  c_loop_ffe_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRAIN} && gears[LOOP_FFE] == GEAR_IDX_W'(0));

  c_loop_ffe_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRAIN} && gears[LOOP_FFE] == GEAR_IDX_W'(1));

  c_loop_ffe_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRAIN} && gears[LOOP_FFE] == GEAR_IDX_W'(2));

  c_loop_ffe_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRAIN} && gears[LOOP_FFE] == GEAR_IDX_W'(3));

  c_loop_ffe_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_FFE] == GEAR_IDX_W'(0));

  c_loop_ffe_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_FFE] == GEAR_IDX_W'(1));

  c_loop_ffe_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_FFE] == GEAR_IDX_W'(2));

  c_loop_ffe_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_FFE] && modes[LOOP_FFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_FFE] == GEAR_IDX_W'(3));

  c_loop_dfe_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRAIN} && gears[LOOP_DFE] == GEAR_IDX_W'(0));

  c_loop_dfe_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRAIN} && gears[LOOP_DFE] == GEAR_IDX_W'(1));

  c_loop_dfe_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRAIN} && gears[LOOP_DFE] == GEAR_IDX_W'(2));

  c_loop_dfe_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRAIN} && gears[LOOP_DFE] == GEAR_IDX_W'(3));

  c_loop_dfe_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_DFE] == GEAR_IDX_W'(0));

  c_loop_dfe_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_DFE] == GEAR_IDX_W'(1));

  c_loop_dfe_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_DFE] == GEAR_IDX_W'(2));

  c_loop_dfe_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_DFE] && modes[LOOP_DFE] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_DFE] == GEAR_IDX_W'(3));

  c_loop_agc_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRAIN} && gears[LOOP_AGC] == GEAR_IDX_W'(0));

  c_loop_agc_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRAIN} && gears[LOOP_AGC] == GEAR_IDX_W'(1));

  c_loop_agc_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRAIN} && gears[LOOP_AGC] == GEAR_IDX_W'(2));

  c_loop_agc_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRAIN} && gears[LOOP_AGC] == GEAR_IDX_W'(3));

  c_loop_agc_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_AGC] == GEAR_IDX_W'(0));

  c_loop_agc_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_AGC] == GEAR_IDX_W'(1));

  c_loop_agc_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_AGC] == GEAR_IDX_W'(2));

  c_loop_agc_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_AGC] && modes[LOOP_AGC] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_AGC] == GEAR_IDX_W'(3));

  c_loop_bw_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRAIN} && gears[LOOP_BW] == GEAR_IDX_W'(0));

  c_loop_bw_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRAIN} && gears[LOOP_BW] == GEAR_IDX_W'(1));

  c_loop_bw_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRAIN} && gears[LOOP_BW] == GEAR_IDX_W'(2));

  c_loop_bw_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRAIN} && gears[LOOP_BW] == GEAR_IDX_W'(3));

  c_loop_bw_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_BW] == GEAR_IDX_W'(0));

  c_loop_bw_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_BW] == GEAR_IDX_W'(1));

  c_loop_bw_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_BW] == GEAR_IDX_W'(2));

  c_loop_bw_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_BW] && modes[LOOP_BW] inside {MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_BW] == GEAR_IDX_W'(3));

  c_loop_ofs_adapt_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_OFS] && modes[LOOP_OFS] inside {MODE_TRAIN, MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_OFS] == GEAR_IDX_W'(0));

  c_loop_ofs_adapt_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_OFS] && modes[LOOP_OFS] inside {MODE_TRAIN, MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_OFS] == GEAR_IDX_W'(1));

  c_loop_ofs_adapt_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_OFS] && modes[LOOP_OFS] inside {MODE_TRAIN, MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_OFS] == GEAR_IDX_W'(2));

  c_loop_ofs_adapt_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_OFS] && modes[LOOP_OFS] inside {MODE_TRAIN, MODE_TRACK, MODE_TRACK_FD} && gears[LOOP_OFS] == GEAR_IDX_W'(3));

  c_loop_tr_train_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRAIN} && gears[LOOP_TR] == GEAR_IDX_W'(0));

  c_loop_tr_train_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRAIN} && gears[LOOP_TR] == GEAR_IDX_W'(1));

  c_loop_tr_train_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRAIN} && gears[LOOP_TR] == GEAR_IDX_W'(2));

  c_loop_tr_train_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRAIN} && gears[LOOP_TR] == GEAR_IDX_W'(3));

  c_loop_tr_track_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK} && gears[LOOP_TR] == GEAR_IDX_W'(0));

  c_loop_tr_track_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK} && gears[LOOP_TR] == GEAR_IDX_W'(1));

  c_loop_tr_track_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK} && gears[LOOP_TR] == GEAR_IDX_W'(2));

  c_loop_tr_track_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK} && gears[LOOP_TR] == GEAR_IDX_W'(3));

  c_loop_tr_track_fd_gear0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK_FD} && gears[LOOP_TR] == GEAR_IDX_W'(0));

  c_loop_tr_track_fd_gear1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK_FD} && gears[LOOP_TR] == GEAR_IDX_W'(1));

  c_loop_tr_track_fd_gear2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK_FD} && gears[LOOP_TR] == GEAR_IDX_W'(2));

  c_loop_tr_track_fd_gear3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[LOOP_TR] && modes[LOOP_TR] inside {MODE_TRACK_FD} && gears[LOOP_TR] == GEAR_IDX_W'(3));

  // Disable and manual entry from each training state
  c_wait_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_WAIT ##1 state == SEQ_IDLE);

  c_echo_train_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN ##1 state == SEQ_IDLE);

  c_search_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_SEARCH ##1 state == SEQ_IDLE);

  c_acq_blind_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_BLIND ##1 state == SEQ_IDLE);

  c_acq_dd_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_DD ##1 state == SEQ_IDLE);

  c_holdover_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_HOLDOVER ##1 state == SEQ_IDLE);

  c_resume_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_RESUME ##1 state == SEQ_IDLE);

  c_qualify_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_QUALIFY ##1 state == SEQ_IDLE);

  c_link_up_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP ##1 state == SEQ_IDLE);

  c_loss_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LOSS ##1 state == SEQ_IDLE);

  c_wait_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_WAIT ##1 state == SEQ_MANUAL);

  c_echo_train_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ECHO_TRAIN ##1 state == SEQ_MANUAL);

  c_search_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_SEARCH ##1 state == SEQ_MANUAL);

  c_acq_blind_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_ACQ_BLIND ##1 state == SEQ_MANUAL);

  c_acq_dd_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_ACQ_DD ##1 state == SEQ_MANUAL);

  c_holdover_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_HOLDOVER ##1 state == SEQ_MANUAL);

  c_resume_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_RESUME ##1 state == SEQ_MANUAL);

  c_qualify_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_QUALIFY ##1 state == SEQ_MANUAL);

  c_link_up_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LINK_UP ##1 state == SEQ_MANUAL);

  c_loss_to_manual :
  cover property (@(posedge clk) disable iff (!rst_n) state == SEQ_LOSS ##1 state == SEQ_MANUAL);

  c_wait_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_WAIT ##1 state == SEQ_WAIT && retrain_event);

  // Failures, losses and retrains
  c_fail_echo_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_ECHO_TIMEOUT]);

  c_fail_far_end_in_echo :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_FAR_END_IN_ECHO]);

  c_fail_acq_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_ACQ_TIMEOUT]);

  c_fail_search :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_SEARCH]);

  c_fail_qualify_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fail_event[FAIL_QUALIFY_TIMEOUT]);

  c_loss_mse :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_LINK_UP && mse > loss_thresh ##1 state == SEQ_LOSS);

  c_loss_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_LINK_UP && level < level_min ##1 state == SEQ_LOSS);

  c_retrain_software :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl.enable && !ctrl.manual && ctrl.retrain &&
      !(state inside {SEQ_IDLE, SEQ_MANUAL, SEQ_LOSS}) ##1 retrain_event);

  c_role_change :
  cover property (@(posedge clk) disable iff (!rst_n) cold_start && trained_before);

  // Long runs that provoke baseline wander
  c_decision_run :
  cover property (@(posedge clk) disable iff (!rst_n) decision_run == RUN_W'(RUN_LENGTH));

endmodule

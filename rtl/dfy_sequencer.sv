// Start-up sequencer: activity and energy detectors, MSE and level estimators, training state machine,
// per-loop gear schedules and the decision output with its elastic buffer.
module dfy_sequencer
  import dfy_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               role_master,
    input  sym_t               tx_symbol,
           dfy_err_if.sink     err,
           dfy_echo_if.mon     echo,
           dfy_sample_if.mon   sample,
           dfy_loop_if.seq     ec_loop,
           dfy_loop_if.seq     ffe_loop,
           dfy_loop_if.seq     dfe_loop,
           dfy_loop_if.seq     agc_loop,
           dfy_loop_if.seq     bw_loop,
           dfy_loop_if.seq     ofs_loop,
           dfy_timing_if.seq   timing,
           dfy_cfg_if.seq_unit cfg,
    output sym_t               rx_symbol,
    output logic               rx_valid,
    output logic               link_ok
);

  logic                         tx_active;
  logic                         tx_settled;
  logic                         echo_fed;
  logic        [     MSE_W-1:0] energy;
  logic        [     MSE_W-1:0] mse;
  logic        [       Z_W-2:0] level;
  logic                         energy_overflow;
  logic                         mse_overflow;
  logic                         level_overflow;
  logic                         mse_preset;

  seq_state_e                   state;
  loop_mode_e  [ NUM_LOOPS-1:0] modes;
  logic        [ NUM_LOOPS-1:0] gear_restart;
  logic        [ NUM_LOOPS-1:0] loop_restart;
  logic        [ NUM_LOOPS-1:0] loop_freeze;
  logic        [ NUM_LOOPS-1:0] gear_active;
  logic        [GEAR_IDX_W-1:0] gears           [NUM_LOOPS];
  logic        [   SHIFT_W-1:0] shifts          [NUM_LOOPS];
  logic        [   SHIFT_W-1:0] shifts2         [NUM_LOOPS];
  gear_table_t [ NUM_LOOPS-1:0] loop_tables;
  logic                         manual_active;
  logic                         cold_start;
  logic                         clear_int;
  logic                         role_q;
  logic                         output_enable;
  logic                         buffer_full;
  logic        [           2:0] occupancy;
  logic        [    FAIL_W-1:0] fail_event;
  logic                         link_up_event;
  logic                         link_loss_event;
  logic                         retrain_event;
  logic                         retrain_busy;

  // The sample stream, forward slips and overflow flags are only seen by the checker
  logic                         unused_inputs;
  assign unused_inputs = ^{
      sample.valid,
      sample.data,
      sample.bw_slicer,
      echo.estimate,
      timing.slip_fwd,
      loop_restart[LOOP_TR],
      energy_overflow,
      mse_overflow,
      level_overflow,
      occupancy
  };

  dfy_seq_activity u_activity (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_symbol      (tx_symbol),
      .residual       (echo.residual),
      .average_shift  (cfg.seq.mse_shift),
      .tx_active      (tx_active),
      .tx_settled     (tx_settled),
      .echo_fed       (echo_fed),
      .energy         (energy),
      .energy_overflow(energy_overflow)
  );

  dfy_seq_estimator u_estimator (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (err.valid),
      .error         (err.error),
      .slicer_in     (err.slicer_in),
      .average_shift (cfg.seq.mse_shift),
      .mse_preset    (mse_preset),
      .mse           (mse),
      .level         (level),
      .mse_overflow  (mse_overflow),
      .level_overflow(level_overflow)
  );

  dfy_seq_fsm u_fsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (cfg.ctrl),
      .manual_modes   (cfg.manual.mode),
      .seq            (cfg.seq),
      .role_master    (role_master),
      .tx_active      (tx_active),
      .tx_settled     (tx_settled),
      .echo_fed       (echo_fed),
      .energy         (energy),
      .mse            (mse),
      .level          (level),
      .gear_ec        (gears[LOOP_EC]),
      .gear_ffe       (gears[LOOP_FFE]),
      .gear_tr        (gears[LOOP_TR]),
      .search_done    (timing.search_done),
      .buffer_full    (buffer_full),
      .state          (state),
      .modes          (modes),
      .gear_restart   (gear_restart),
      .loop_restart   (loop_restart),
      .cold_start     (cold_start),
      .clear_int      (clear_int),
      .role_q         (role_q),
      .mse_preset     (mse_preset),
      .output_enable  (output_enable),
      .link_ok        (link_ok),
      .fail_event     (fail_event),
      .link_up_event  (link_up_event),
      .link_loss_event(link_loss_event),
      .retrain_event  (retrain_event),
      .retrain_busy   (retrain_busy)
  );

  // Gear schedules, the echo canceller switches tables with its mode
  assign manual_active = state == SEQ_MANUAL;

  assign loop_tables[LOOP_EC] = (modes[LOOP_EC] == MODE_TRAIN) ? cfg.seq.gears[SCHED_EC_TRAIN] :
      cfg.seq.gears[SCHED_EC_TRACK];
  assign loop_tables[LOOP_FFE] = cfg.seq.gears[SCHED_FFE];
  assign loop_tables[LOOP_DFE] = cfg.seq.gears[SCHED_DFE];
  assign loop_tables[LOOP_AGC] = cfg.seq.gears[SCHED_AGC];
  assign loop_tables[LOOP_BW] = cfg.seq.gears[SCHED_BW];
  assign loop_tables[LOOP_OFS] = cfg.seq.gears[SCHED_OFS];
  assign loop_tables[LOOP_TR] = cfg.seq.gears[SCHED_TR];

  assign loop_freeze[LOOP_EC] = ec_loop.freeze;
  assign loop_freeze[LOOP_FFE] = ffe_loop.freeze;
  assign loop_freeze[LOOP_DFE] = dfe_loop.freeze;
  assign loop_freeze[LOOP_AGC] = agc_loop.freeze;
  assign loop_freeze[LOOP_BW] = bw_loop.freeze;
  assign loop_freeze[LOOP_OFS] = ofs_loop.freeze;
  assign loop_freeze[LOOP_TR] = 1'b0;

  for (genvar loop = 0; loop < NUM_LOOPS; loop++) begin : g_gear
    assign gear_active[loop] = (modes[loop] != MODE_HOLD) && !loop_freeze[loop];

    dfy_seq_gear u_gear (
        .clk        (clk),
        .rst_n      (rst_n),
        .table_in   (loop_tables[loop]),
        .active     (gear_active[loop]),
        .restart    (gear_restart[loop]),
        .manual     (manual_active),
        .manual_gear(cfg.manual.gear),
        .gear_index (gears[loop]),
        .shift      (shifts[loop]),
        .shift2     (shifts2[loop])
    );
  end

  // Loop control
  assign ec_loop.mode = modes[LOOP_EC];
  assign ec_loop.shift = shifts[LOOP_EC];
  assign ec_loop.restart = loop_restart[LOOP_EC];
  assign ffe_loop.mode = modes[LOOP_FFE];
  assign ffe_loop.shift = shifts[LOOP_FFE];
  assign ffe_loop.restart = loop_restart[LOOP_FFE];
  assign dfe_loop.mode = modes[LOOP_DFE];
  assign dfe_loop.shift = shifts[LOOP_DFE];
  assign dfe_loop.restart = loop_restart[LOOP_DFE];
  assign agc_loop.mode = modes[LOOP_AGC];
  assign agc_loop.shift = shifts[LOOP_AGC];
  assign agc_loop.restart = loop_restart[LOOP_AGC];
  assign bw_loop.mode = modes[LOOP_BW];
  assign bw_loop.shift = shifts[LOOP_BW];
  assign bw_loop.restart = loop_restart[LOOP_BW];
  assign ofs_loop.mode = modes[LOOP_OFS];
  assign ofs_loop.shift = shifts[LOOP_OFS];
  assign ofs_loop.restart = loop_restart[LOOP_OFS];

  assign timing.mode = modes[LOOP_TR];
  assign timing.kp_shift = shifts[LOOP_TR];
  assign timing.ki_shift = shifts2[LOOP_TR];
  assign timing.clear_int = clear_int;
  assign timing.cold_start = cold_start;
  assign timing.role_master = role_q;

  // Decision output
  dfy_seq_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .output_enable(output_enable),
      .in_valid     (err.valid),
      .in_symbol    (err.decision),
      .slip_bwd     (timing.slip_bwd),
      .main_pos     (cfg.ffe.main_pos),
      .full         (buffer_full),
      .occupancy    (occupancy),
      .rx_symbol    (rx_symbol),
      .rx_valid     (rx_valid)
  );

  // Status
  assign cfg.tx_active = tx_active;
  assign cfg.status.state = state;
  assign cfg.status.link_ok = link_ok;
  assign cfg.status.role_master = role_q;
  assign cfg.status.mse = mse;
  assign cfg.status.level = level;
  assign cfg.status.fail_event = fail_event;
  assign cfg.status.link_up_event = link_up_event;
  assign cfg.status.link_loss_event = link_loss_event;
  assign cfg.status.retrain_event = retrain_event;
  assign cfg.status.retrain_busy = retrain_busy;

endmodule

// Assertions for the timing recovery
module dfy_timing_recovery_chk
  import dfy_pkg::*;
#(
    parameter int unsigned ERROR_W  = X_W + 2,
    parameter int unsigned PROP_W   = PI_W + PHASE_FRAC_W + FREQ_FRAC_W,
    parameter int unsigned SQUARE_W = 2 * X_W,
    parameter int unsigned ENERGY_W = 32
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              dsp_rst_n,
    input logic                              sample_valid,
    input logic signed [            X_W-1:0] sample_data,
    input logic                              err_valid,
    input logic        [      FFE_POS_W-1:0] main_pos,
    input logic                              role_master,
    input logic        [           PI_W-1:0] pi_code,
    input logic                              slip_fwd,
    input logic                              slip_bwd,
    input logic signed [            X_W-1:0] cursor,
    input logic                              det_valid,
    input logic signed [        ERROR_W-1:0] det_error,
    input logic                              step_en,
    input logic        [        SHIFT_W-1:0] kp_shift,
    input logic        [        SHIFT_W-1:0] ki_shift,
    input logic signed [         PROP_W-1:0] prop,
    input logic signed [         FREQ_W-1:0] inc,
    input logic signed [         FREQ_W-1:0] freq,
    input logic        [TR_FREQ_LIMIT_W-1:0] freq_limit,
    input logic                              freq_hold,
    input logic signed [         FREQ_W-1:0] centre,
    input logic                              update_en,
    input logic                              full_duplex,
    input loop_mode_e                        mode,
    input logic                              freeze,
    input logic                              clear_int,
    input logic                              cold_start,
    input logic        [ TR_DEAD_BAND_W-1:0] dead_band,
    input logic signed [         PROP_W-1:0] filtered,
    input logic        [         PROP_W-1:0] phase,
    input logic                              step_up,
    input logic                              step_down,
    input logic                              accumulate,
    input logic        [       SQUARE_W-1:0] square,
    input logic        [       ENERGY_W-1:0] energy,
    input logic                              force_en,
    input logic                              sat_event
);

  localparam int unsigned ALIGN_LAT = LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned RING_W = 5;
  localparam int unsigned RING_SIZE = 1 << RING_W;
  localparam int unsigned STEP_FRAC_W = PHASE_FRAC_W + FREQ_FRAC_W;
  localparam longint PropMax = (64'sd1 <<< (PROP_W - 1)) - 1;
  localparam longint PropMin = -PropMax - 1;
  localparam longint FreqMax = (64'sd1 <<< (FREQ_W - 1)) - 1;
  localparam longint FreqMin = -FreqMax - 1;
  localparam longint EnergyMax = (64'sd1 <<< ENERGY_W) - 1;
  localparam logic [PI_W-1:0] CodeMax = PI_W'(PI_STEPS - 1);

  logic                        unit_run;
  logic signed [      X_W-1:0] ring            [RING_SIZE];
  logic        [   RING_W-1:0] write_index;
  logic        [   RING_W-1:0] index_pipe      [ALIGN_LAT];
  logic        [ALIGN_LAT-1:0] valid_pipe;
  logic        [          4:0] seen;
  logic        [          4:0] seen_pipe       [ALIGN_LAT];
  logic                        history_known;
  logic signed [      X_W-1:0] expected_cursor;
  logic        [FFE_POS_W-1:0] main_pos_q;
  longint                      freq_high;
  longint                      freq_low;
  longint                      window;

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint scaled_step(input logic signed [ERROR_W-1:0] error,
                                         input logic [SHIFT_W-1:0] shift);
    longint value;
    value = longint'(error) <<< STEP_FRAC_W;
    return value >>> shift;
  endfunction

  function automatic logic one_step(input logic [PI_W-1:0] now, input logic [PI_W-1:0] previous);
    logic [PI_W-1:0] delta;
    delta = now - previous;
    return (delta == '0) || (delta == PI_W'(1)) || (delta == '1);
  endfunction

  assign unit_run = rst_n && dsp_rst_n;

  // Reference alignment: ring of valid FE samples, indexed per cycle
  always_ff @(posedge clk) begin
    if (!unit_run) begin
      write_index <= '0;
      seen        <= '0;
      valid_pipe  <= '0;
      for (int k = 0; k < ALIGN_LAT; k++) begin
        index_pipe[k] <= '0;
        seen_pipe[k]  <= '0;
      end
    end else begin
      if (sample_valid) begin
        ring[write_index] <= sample_data;
        write_index <= write_index + 1'b1;
        if (seen != '1) seen <= seen + 1'b1;
      end
      index_pipe[0] <= write_index;
      seen_pipe[0]  <= seen;
      valid_pipe    <= {valid_pipe[ALIGN_LAT-2:0], sample_valid};
      for (int k = 1; k < ALIGN_LAT; k++) begin
        index_pipe[k] <= index_pipe[k-1];
        seen_pipe[k]  <= seen_pipe[k-1];
      end
    end
  end

  // The detector registers its cursor, so the tap select is that of the cycle before
  always_ff @(posedge clk) begin
    main_pos_q <= main_pos;
  end

  assign history_known   = seen_pipe[ALIGN_LAT-1] >= 5'(main_pos_q);
  assign expected_cursor = ring[index_pipe[ALIGN_LAT-1]-RING_W'(main_pos_q)];

  // Slew: one step per clock modulo 128 outside rst_n, held in soft reset
  a_slew :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> one_step(
      pi_code, $past(pi_code)
  ))
  else $error("pi_code moved from %0d to %0d", $past(pi_code), pi_code);

  a_soft_reset_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      dsp_rst_n
  ) |-> pi_code == $past(
      pi_code
  ));

  // Slips only in the master and only on a 127/0 crossing
  a_slip_fwd_cause :
  assert property (@(posedge clk) disable iff (!rst_n) slip_fwd |-> $past(
      role_master
  ) && $past(
      pi_code
  ) == CodeMax && pi_code == '0);

  a_slip_bwd_cause :
  assert property (@(posedge clk) disable iff (!rst_n) slip_bwd |-> $past(
      role_master
  ) && $past(
      pi_code
  ) == '0 && pi_code == CodeMax);

  a_slip_fwd_seen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      role_master
  ) && $past(
      pi_code
  ) == CodeMax && pi_code == '0 |-> slip_fwd);

  a_slip_bwd_seen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      role_master
  ) && $past(
      pi_code
  ) == '0 && pi_code == CodeMax |-> slip_bwd);

  a_slip_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(slip_fwd && slip_bwd));

  // Detector alignment: LAT_FFE_PIPE + LAT_DFE cycles, then main_pos valid samples
  a_align_valid :
  assert property (@(posedge clk) disable iff (!unit_run) err_valid == valid_pipe[ALIGN_LAT-1])
  else $error("error bus valid does not follow the FE valid by %0d cycles", ALIGN_LAT);

  a_align_cursor :
  assert property (@(posedge clk) disable iff (!unit_run)
                   err_valid && valid_pipe[ALIGN_LAT-1] && history_known |->
                   cursor == expected_cursor)
  else $error("detector cursor %0d, expected %0d", cursor, expected_cursor);

  a_det_valid :
  assert property (@(posedge clk) disable iff (!unit_run)
                   det_valid == (err_valid && valid_pipe[ALIGN_LAT-1]));

  // Loop filter: shifted steps and frequency saturate instead of wrapping
  a_prop_step :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run
  ) |-> longint'(prop) == ($past(
      step_en
  ) ? clamp(
      scaled_step($past(det_error), $past(kp_shift)), PropMin, PropMax
  ) : 0));

  a_inc_step :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run
  ) |-> longint'(inc) == ($past(
      step_en && !full_duplex
  ) ? clamp(
      scaled_step($past(det_error), $past(ki_shift)), FreqMin, FreqMax
  ) : 0));

  // Clip window around the centre, full range for a limit of 0
  assign window = longint'(freq_limit) <<< TR_FREQ_LIMIT_SHIFT;
  assign freq_high = (freq_limit == '0) ? FreqMax : clamp(
      longint'(centre) + window, FreqMin, FreqMax
  );
  assign freq_low = (freq_limit == '0) ? FreqMin : clamp(
      longint'(centre) - window, FreqMin, FreqMax
  );

  // Clear in both roles, decoded here from the ports, and the slave's nudge of the cycle before
  logic   cleared;
  longint nudge;
  assign cleared = cold_start || clear_int;

  a_freq_no_wrap :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && !cleared && !full_duplex && !freq_hold
  ) |-> longint'(freq) == clamp(
      longint'($past(freq)) + longint'($past(inc)) + $past(nudge), $past(freq_low), $past(freq_high)
  ));

  a_centre_follow :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run
  ) |-> centre == ($past(
      cleared
  ) ? '0 : ($past(
      !update_en || full_duplex
  ) ? $past(
      freq
  ) : $past(
      centre
  ))));

  // Full-duplex tracking: the master's frequency holds, by the mode alone
  a_freq_hold_track_fd :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run
  ) && $past(
      mode == MODE_TRACK_FD && role_master && !force_en && !clear_int && !cold_start
  ) |-> freq == $past(
      freq
  ))
  else $error("frequency moved from %0d to %0d in TRACK_FD", $past(freq), freq);

  a_freq_hold :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && !cleared && freq_hold
  ) |-> freq == $past(
      freq
  ));

  a_freq_clear :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && cleared
  ) |-> freq == '0 && centre == '0)
  else $error("clear left frequency %0d, centre %0d", freq, centre);

  // Search energy saturates instead of wrapping
  a_energy_no_wrap :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run
  ) && $past(
      accumulate
  ) |-> longint'(energy) == clamp(
      longint'($past(energy)) + longint'($past(square)), 0, EnergyMax
  ));

  // A forced code never clamps, and the loop makes no steps while it is forced
  logic [1:0] forced_q;
  always_ff @(posedge clk) begin
    if (!unit_run) begin
      forced_q <= '0;
    end else begin
      forced_q <= {forced_q[0], force_en};
    end
  end

  a_force_no_event :
  assert property (@(posedge clk) disable iff (!unit_run) (forced_q == 2'b11) |-> !sat_event);

  // Dead band and dwell, counted here on their own
  localparam longint HalfCode = 64'sd1 <<< (STEP_FRAC_W - 1);

  logic   duplex_q;
  logic   duplex_first;
  longint level;
  longint band;
  logic   over_up;
  logic   over_down;
  logic   due_up;
  logic   due_down;
  int     run;
  logic   run_up;

  assign duplex_first = full_duplex && !duplex_q;
  assign level = (longint'(filtered) + HalfCode) >>> STEP_FRAC_W;
  assign band = longint'(dead_band);
  assign over_up = level > band;
  assign over_down = level < -band;
  assign due_up = full_duplex && !duplex_first && !freeze && over_up &&
      (level > band + 1 || (run_up && run == int'(TR_BAND_DWELL) - 1));
  assign due_down = full_duplex && !duplex_first && !freeze && over_down &&
      (level < -band - 1 || (!run_up && run == int'(TR_BAND_DWELL) - 1));

  always_ff @(posedge clk) begin
    if (!unit_run) begin
      duplex_q <= 1'b0;
      run      <= 0;
      run_up   <= 1'b0;
    end else begin
      duplex_q <= full_duplex;
      if (!full_duplex || duplex_first || cold_start || due_up || due_down) begin
        run <= 0;
      end else if (freeze) begin
        run <= run;
      end else if (!(over_up || over_down)) begin
        run <= 0;
      end else if (run != 0 && run_up == over_up) begin
        run <= run + 1;
      end else begin
        run    <= 1;
        run_up <= over_up;
      end
    end
  end

  a_band_step :
  assert property (@(posedge clk) disable iff (!unit_run) step_up == due_up && step_down == due_down)
  else
    $error("reference step %0d%0d at level %0d after %0d cycles", step_up, step_down, level, run);

  // Filtered error: leak with the shift of the cycle before, one code out per reference step
  localparam longint FilteredMax = (64'sd1 <<< (PROP_W - 1)) - 1;
  localparam longint FilteredMin = -FilteredMax - 1;
  localparam longint OneCode = 64'sd1 <<< STEP_FRAC_W;

  a_filtered_update :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run, 2
  ) && $past(
      unit_run && full_duplex && !duplex_first && !freeze && !cold_start
  ) |-> longint'(filtered) == clamp(
      longint'($past(
          filtered
      )) + longint'($past(
          prop
      )) - (longint'($past(
          filtered
      )) >>> $past(
          kp_shift, 2
      )) - ($past(
          step_up
      ) ? OneCode : 0) + ($past(
          step_down
      ) ? OneCode : 0),
      FilteredMin,
      FilteredMax
  ));

  // Freeze in TRACK_FD: no step, the filtered error and the dwell count stand
  a_duplex_freeze :
  assert property (@(posedge clk) disable iff (!unit_run) full_duplex && freeze |->
      !step_up && !step_down);

  a_duplex_freeze_hold :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && full_duplex && !duplex_first && freeze && !cold_start
  ) && full_duplex |-> filtered == $past(
      filtered
  ));

  // Entry: reference on the code of the same edge, the rest of the phase in the filtered error
  a_duplex_align :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && duplex_first && !cold_start
  ) |-> phase == {pi_code, STEP_FRAC_W'(0)} && filtered == PROP_W'($past(
      phase
  ) - {pi_code, STEP_FRAC_W'(0)}));

  // Slave frequency nudge, one clock after each step of the reference
  localparam longint Nudge = longint'(TR_FREQ_NUDGE);
  always_ff @(posedge clk) begin
    if (!unit_run || cleared || role_master) nudge <= 0;
    else if (due_up) nudge <= Nudge;
    else if (due_down) nudge <= -Nudge;
    else nudge <= 0;
  end

  a_slave_nudge :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && full_duplex && !role_master && !clear_int && !cold_start
  ) |-> longint'(freq) == clamp(
      longint'($past(freq)) + $past(nudge), $past(freq_low), $past(freq_high)
  ))
  else
    $error(
        "slave frequency %0d in TRACK_FD, from %0d with nudge %0d", freq, $past(freq), $past(nudge)
    );

  a_master_reference_still :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && full_duplex && !duplex_first && role_master && !cold_start
  ) |-> phase[STEP_FRAC_W-1:0] == $past(
      phase[STEP_FRAC_W-1:0]
  ));

  a_slave_one_way :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && full_duplex && !role_master && !force_en
  ) && ($past(
      longint'(freq)
  ) >= longint'(TR_ONE_WAY_FREQ)) |-> pi_code - $past(
      pi_code
  ) != '1);

  a_slave_one_way_down :
  assert property (@(posedge clk) disable iff (!unit_run) $past(
      unit_run && full_duplex && !role_master && !force_en
  ) && ($past(
      longint'(freq)
  ) <= -longint'(TR_ONE_WAY_FREQ)) |-> pi_code - $past(
      pi_code
  ) != PI_W'(1));

  c_slip_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_fwd);
  c_slip_bwd :
  cover property (@(posedge clk) disable iff (!rst_n) slip_bwd);
  c_slave_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) !role_master && $past(
      pi_code
  ) == CodeMax && pi_code == '0);
  c_prop_saturated :
  cover property (@(posedge clk) disable iff (!unit_run) longint'(prop) == PropMax);
  c_band_step_at_once :
  cover property (@(posedge clk) disable iff (!unit_run) (step_up || step_down) && (level > band + 1 || level < -band - 1));
  c_band_step_dwell :
  cover property (@(posedge clk) disable iff (!unit_run) (step_up || step_down) && (level == band + 1 || level == -band - 1));
  c_slave_nudge :
  cover property (@(posedge clk) disable iff (!unit_run) full_duplex && !role_master && nudge != 0);
  c_duplex_freeze_due :
  cover property (@(posedge clk) disable iff (!unit_run) full_duplex && !duplex_first && freeze &&
      (level > band + 1 || level < -band - 1));
  c_clear_int_slave :
  cover property (@(posedge clk) disable iff (!unit_run) clear_int && !role_master && centre != 0);
  c_one_way_hold :
  cover property (@(posedge clk) disable iff (!unit_run) full_duplex && !role_master && (((longint'(
      freq
  ) >= longint'(TR_ONE_WAY_FREQ)) && step_down) || ((longint'(
      freq
  ) <= -longint'(TR_ONE_WAY_FREQ)) && step_up)));

endmodule

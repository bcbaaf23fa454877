// Training state machine of the start-up sequencer.
// It follows the four training windows from what the block can see: its own transmitter and the far-end
// energy after echo subtraction. Each state sets every loop's mode and restarts the gears that begin a new
// schedule; timeouts, a far end heard during echo training, a loss and a software request all restart
// training through WAIT without a reset.
module dfy_seq_fsm
  import dfy_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  ctrl_t                       ctrl,
    input  loop_mode_e [ NUM_LOOPS-1:0] manual_modes,
    input  seq_cfg_t                    seq,
    input  logic                        role_master,
    input  logic                        tx_active,
    input  logic                        tx_settled,
    input  logic                        echo_fed,
    input  logic       [     MSE_W-1:0] energy,
    input  logic       [     MSE_W-1:0] mse,
    input  logic       [       Z_W-2:0] level,
    input  logic       [GEAR_IDX_W-1:0] gear_ec,
    input  logic       [GEAR_IDX_W-1:0] gear_ffe,
    input  logic       [GEAR_IDX_W-1:0] gear_tr,
    input  logic                        search_done,
    input  logic                        buffer_full,
    output seq_state_e                  state,
    output loop_mode_e [ NUM_LOOPS-1:0] modes,
    output logic       [ NUM_LOOPS-1:0] gear_restart,
    output logic       [ NUM_LOOPS-1:0] loop_restart,
    output logic                        cold_start,
    output logic                        clear_int,
    output logic                        role_q,
    output logic                        mse_preset,
    output logic                        output_enable,
    output logic                        link_ok,
    output logic       [    FAIL_W-1:0] fail_event,
    output logic                        link_up_event,
    output logic                        link_loss_event,
    output logic                        retrain_event,
    output logic                        retrain_busy
);

  localparam int unsigned TIME_W = DWELL_W + DWELL_UNIT_LOG2;
  localparam logic [GEAR_IDX_W-1:0] LAST_GEAR = GEAR_IDX_W'(GEAR_COUNT - 1);
  localparam logic [TIME_W-1:0] SEARCH_GUARD = TIME_W'(4);
  localparam int unsigned QUIET_HOLDOFF_LOG2 = 3;
  localparam logic [MSE_W-1:0] MSE_MAX = '1;
  // Window 1 fails on a far end only once it has been heard over our own transmitter for twice the
  // activity span. When window 2 follows window 1 at once, tx_active still holds for up to
  // TX_ACTIVE_WINDOW cycles after our last symbol, while the partner's signal is already in the energy.
  localparam int unsigned FAR_OVERLAP_CYCLES = 2 * TX_ACTIVE_WINDOW;
  localparam int unsigned FAR_OVERLAP_W = $clog2(FAR_OVERLAP_CYCLES);
  localparam logic [FAR_OVERLAP_W-1:0] FAR_OVERLAP_LAST = FAR_OVERLAP_W'(FAR_OVERLAP_CYCLES - 1);

  // Loop masks by loop_e
  localparam logic [NUM_LOOPS-1:0] MASK_EC = NUM_LOOPS'(1) << LOOP_EC;
  localparam logic [NUM_LOOPS-1:0] MASK_FFE = NUM_LOOPS'(1) << LOOP_FFE;
  localparam logic [NUM_LOOPS-1:0] MASK_DFE = NUM_LOOPS'(1) << LOOP_DFE;
  localparam logic [NUM_LOOPS-1:0] MASK_AGC = NUM_LOOPS'(1) << LOOP_AGC;
  localparam logic [NUM_LOOPS-1:0] MASK_BW = NUM_LOOPS'(1) << LOOP_BW;
  localparam logic [NUM_LOOPS-1:0] MASK_TR = NUM_LOOPS'(1) << LOOP_TR;
  localparam logic [NUM_LOOPS-1:0] MASK_ALL = '1;
  localparam logic [NUM_LOOPS-1:0] MASK_WARM = MASK_FFE | MASK_DFE | MASK_AGC | MASK_BW |
      (NUM_LOOPS'(1) << LOOP_OFS);

  logic                           train_valid;
  logic                           train_role;
  logic                           phase_found;
  logic                           phase_found_next;
  logic                           done_q;
  logic                           done_now;
  logic                           echo_quiet;
  logic                           manual_link;
  logic                           manual_link_next;
  logic       [       TIME_W-1:0] state_timer;
  logic       [       TIME_W-1:0] timeout_limit;
  logic       [       TIME_W-1:0] quiet_holdoff;
  logic       [       TIME_W-1:0] quiet_timer;
  logic       [       TIME_W-1:0] qual_count;
  logic       [       TIME_W-1:0] loss_count;
  logic       [       TIME_W-1:0] qual_limit;
  logic       [       TIME_W-1:0] loss_limit;
  logic                           timeout_hit;
  logic                           qual_hit;
  logic                           loss_hit;
  logic                           qual_counting;
  logic                           loss_counting;

  logic                           energy_high;
  logic                           energy_low;
  logic                           mse_below_dd;
  logic                           mse_below_qual;
  logic                           mse_preset_q;
  logic                           mse_preset_recent;
  // The transmitter of window 2 stays active for 32 cycles after it stops, so RESUME
  // waits for it to go quiet before it takes activity as the start of window 4
  logic                           resume_armed;
  // After a retrain the transmitter of the window in which it started still reads as active, so the
  // master takes activity in WAIT as window 1 only once it has seen it low there. A start from IDLE or
  // MANUAL is armed at once.
  logic                           wait_armed;
  logic       [              1:0] settled_delay;
  logic                           loss_condition;
  logic                           far_present;
  logic                           echo_done;
  logic                           acq_done;
  logic                           search_ok;

  seq_state_e                     state_next;
  logic                           state_change;
  logic                           training_start;
  logic                           retrain;
  logic                           cold;
  logic                           manual_enter;
  logic       [       FAIL_W-1:0] fail_next;
  loop_mode_e [    NUM_LOOPS-1:0] modes_next;

  logic                           window1;
  logic                           far_overlap_now;
  logic       [FAR_OVERLAP_W-1:0] far_overlap;
  logic                           far_overlap_hit;

  // Gear tables are read by the gear schedulers
  logic                           unused_gears;
  assign unused_gears = ^seq.gears;

  // Threshold flags, registered
  // The estimator output shows a preset two edges after mse_preset, so in the cycle of the preset and the
  // one after it the MSE flags are formed from the preset value instead. No state can then act on an MSE
  // from before the preset.
  assign mse_preset_recent = mse_preset || mse_preset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_high <= 1'b0;
      energy_low <= 1'b0;
      mse_preset_q <= 1'b0;
      mse_below_dd <= 1'b0;
      mse_below_qual <= 1'b0;
      loss_condition <= 1'b0;
    end else begin
      energy_high <= energy > seq.far_end_thresh;
      energy_low <= energy < (seq.far_end_thresh >> 1);
      mse_preset_q <= mse_preset;
      mse_below_dd <= !mse_preset_recent && (mse < seq.dd_thresh);
      mse_below_qual <= !mse_preset_recent && (mse < seq.qual_thresh) && (level >= seq.level_min);
      loss_condition <= (mse_preset_recent ? (seq.loss_thresh != MSE_MAX) : (mse > seq.loss_thresh)) ||
          (level < seq.level_min);
    end
  end

  // The accumulator clears as tx_settled rises, but the average output and energy_high still show the old
  // echo for two cycles, so the rise of tx_settled is delayed by as much before it can qualify a far end.
  // Its fall is not delayed, because the average still holds the window-1 far end when the slave enters
  // HOLDOVER.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_delay <= '0;
    end else begin
      settled_delay <= {settled_delay[0], tx_settled};
    end
  end

  // Far end and per-window completion
  assign far_present = energy_high && ((tx_settled && settled_delay[1]) || echo_quiet);
  assign echo_done = echo_quiet && (gear_ec == LAST_GEAR);
  assign acq_done = (state == SEQ_ACQ_DD) && mse_below_dd && (gear_tr == LAST_GEAR) &&
      (gear_ffe == LAST_GEAR);
  assign search_ok = search_done && (state_timer >= SEARCH_GUARD);

  // Far end over our own transmitter in window 1
  // The register counts the earlier cycles of the run, so the 64th cycle itself decides and window 1
  // ends at the edge that closes it, as the qualification and loss runs do.
  assign window1 = (state == SEQ_ECHO_TRAIN) && !phase_found;
  assign far_overlap_now = window1 && tx_active && far_present;
  assign far_overlap_hit = far_overlap_now && (far_overlap == FAR_OVERLAP_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_overlap <= '0;
    end else if (far_overlap_now && !far_overlap_hit) begin
      far_overlap <= far_overlap + 1'b1;
    end else begin
      far_overlap <= '0;
    end
  end

  always_comb begin
    case (state)
      SEQ_ECHO_TRAIN, SEQ_HOLDOVER: done_now = echo_done;
      SEQ_SEARCH: done_now = search_ok;
      SEQ_ACQ_DD: done_now = acq_done;
      default: done_now = 1'b0;
    endcase
  end

  // Window timeouts
  always_comb begin
    case (state)
      SEQ_ECHO_TRAIN, SEQ_HOLDOVER: timeout_limit = {seq.win_timeout_echo, DWELL_UNIT_LOG2'(0)};
      SEQ_SEARCH, SEQ_ACQ_BLIND, SEQ_ACQ_DD:
      timeout_limit = {seq.win_timeout_acq, DWELL_UNIT_LOG2'(0)};
      SEQ_QUALIFY: timeout_limit = {seq.win_timeout_qualify, DWELL_UNIT_LOG2'(0)};
      default: timeout_limit = '0;
    endcase
  end

  assign timeout_hit = (timeout_limit != '0) && !done_q && !done_now &&
      ((state_timer + 1'b1) >= timeout_limit);
  assign quiet_holdoff = TIME_W'(1 << QUIET_HOLDOFF_LOG2) << seq.mse_shift;

  // Qualification and loss runs
  assign qual_limit = {seq.qual_time, DWELL_UNIT_LOG2'(0)};
  assign loss_limit = {seq.loss_time, DWELL_UNIT_LOG2'(0)};
  assign qual_counting = (state == SEQ_QUALIFY) || ((state == SEQ_MANUAL) && !manual_link);
  assign loss_counting = (state == SEQ_LINK_UP) || ((state == SEQ_MANUAL) && manual_link);
  assign qual_hit = qual_counting && mse_below_qual && ((qual_count + 1'b1) >= qual_limit);
  assign loss_hit = loss_counting && loss_condition && ((loss_count + 1'b1) >= loss_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qual_count <= '0;
      loss_count <= '0;
    end else begin
      if (qual_counting && mse_below_qual && !qual_hit && (qual_count != '1)) begin
        qual_count <= qual_count + 1'b1;
      end else begin
        qual_count <= '0;
      end
      if (loss_counting && loss_condition && !loss_hit && (loss_count != '1)) begin
        loss_count <= loss_count + 1'b1;
      end else begin
        loss_count <= '0;
      end
    end
  end

  // Next state
  always_comb begin
    state_next = state;
    fail_next = '0;
    training_start = 1'b0;
    retrain = 1'b0;
    manual_enter = 1'b0;
    phase_found_next = phase_found;

    if (!ctrl.enable) begin
      state_next = SEQ_IDLE;
    end else if (ctrl.manual) begin
      state_next   = SEQ_MANUAL;
      manual_enter = state != SEQ_MANUAL;
    end else begin
      case (state)
        SEQ_IDLE, SEQ_MANUAL: training_start = 1'b1;

        SEQ_WAIT: begin
          if (role_q && tx_active && wait_armed) begin
            state_next = SEQ_ECHO_TRAIN;
          end else if (!tx_active && far_present) begin
            state_next = role_q ? SEQ_SEARCH : SEQ_ACQ_BLIND;
          end
        end

        SEQ_ECHO_TRAIN, SEQ_HOLDOVER: begin
          // Window 1 has no far-end exit in full duplex, trained or not, because only window 3 counts
          if (window1) begin
            if (!tx_active && far_present) begin
              state_next = SEQ_SEARCH;
            end else if (far_overlap_hit) begin
              fail_next[FAIL_FAR_END_IN_ECHO] = 1'b1;
            end else if (timeout_hit) begin
              fail_next[FAIL_ECHO_TIMEOUT] = 1'b1;
            end
          end else if (far_present && echo_done) begin
            state_next = (state == SEQ_HOLDOVER) ? SEQ_RESUME : SEQ_QUALIFY;
          end else if (far_present && !done_q) begin
            fail_next[tx_active?FAIL_FAR_END_IN_ECHO : FAIL_ECHO_TIMEOUT] = 1'b1;
          end else if (timeout_hit) begin
            fail_next[FAIL_ECHO_TIMEOUT] = 1'b1;
          end
        end

        SEQ_SEARCH: begin
          if (tx_active || timeout_hit) begin
            fail_next[FAIL_SEARCH] = 1'b1;
          end else if (search_ok) begin
            state_next = SEQ_ACQ_BLIND;
          end
        end

        SEQ_ACQ_BLIND: begin
          if (tx_active || timeout_hit) begin
            fail_next[FAIL_ACQ_TIMEOUT] = 1'b1;
          end else if (mse_below_dd) begin
            state_next = SEQ_ACQ_DD;
          end
        end

        SEQ_ACQ_DD: begin
          if (tx_active) begin
            if (done_q || acq_done) begin
              state_next = role_q ? SEQ_ECHO_TRAIN : SEQ_HOLDOVER;
              phase_found_next = role_q;
            end else begin
              fail_next[FAIL_ACQ_TIMEOUT] = 1'b1;
            end
          end else if (timeout_hit) begin
            fail_next[FAIL_ACQ_TIMEOUT] = 1'b1;
          end
        end

        SEQ_RESUME: begin
          if (tx_active && resume_armed) begin
            state_next = SEQ_QUALIFY;
          end
        end

        SEQ_QUALIFY: begin
          if (qual_hit) begin
            state_next = SEQ_LINK_UP;
          end else if (timeout_hit) begin
            fail_next[FAIL_QUALIFY_TIMEOUT] = 1'b1;
          end
        end

        SEQ_LINK_UP: begin
          if (loss_hit || buffer_full) begin
            state_next = SEQ_LOSS;
          end
        end

        default: begin
          training_start = 1'b1;
          retrain = 1'b1;
        end
      endcase

      // A request meeting a loss is absorbed by the retrain that follows LOSS
      if ((fail_next != '0) || (ctrl.retrain && (state_next != SEQ_LOSS) && (state != SEQ_IDLE) &&
                                (state != SEQ_MANUAL) && (state != SEQ_LOSS))) begin
        training_start = 1'b1;
        retrain = 1'b1;
      end

      if (training_start) begin
        state_next = SEQ_WAIT;
        phase_found_next = 1'b0;
      end
    end
  end

  assign state_change = state_next != state;
  assign cold = !train_valid || (role_master != train_role);

  // Loop modes by state
  always_comb begin
    modes_next = {NUM_LOOPS{MODE_HOLD}};
    if (state_next != SEQ_IDLE && state_next != SEQ_LOSS) begin
      modes_next[LOOP_OFS] = MODE_TRAIN;
    end
    case (state_next)
      SEQ_ECHO_TRAIN, SEQ_HOLDOVER: begin
        modes_next[LOOP_EC] = MODE_TRAIN;
        modes_next[LOOP_BW] = MODE_TRAIN;
      end
      SEQ_SEARCH: modes_next[LOOP_TR] = MODE_TRAIN;
      SEQ_ACQ_BLIND: begin
        modes_next[LOOP_FFE] = MODE_TRAIN;
        modes_next[LOOP_DFE] = MODE_TRAIN;
        modes_next[LOOP_AGC] = MODE_TRAIN;
        modes_next[LOOP_TR]  = MODE_TRACK;
      end
      SEQ_ACQ_DD, SEQ_RESUME: begin
        modes_next[LOOP_FFE] = MODE_TRACK;
        modes_next[LOOP_DFE] = MODE_TRACK;
        modes_next[LOOP_AGC] = MODE_TRACK;
        modes_next[LOOP_BW]  = MODE_TRACK;
        modes_next[LOOP_TR]  = MODE_TRACK;
      end
      SEQ_QUALIFY, SEQ_LINK_UP: begin
        modes_next[LOOP_EC]  = MODE_TRACK_FD;
        modes_next[LOOP_FFE] = MODE_TRACK;
        modes_next[LOOP_DFE] = MODE_TRACK;
        modes_next[LOOP_AGC] = MODE_TRACK;
        modes_next[LOOP_BW]  = MODE_TRACK;
        modes_next[LOOP_TR]  = MODE_TRACK_FD;
      end
      SEQ_MANUAL: modes_next = manual_modes;
      default: ;
    endcase
  end

  // Gears that begin a new schedule on entry
  always_comb begin
    gear_restart = '0;
    if (training_start) begin
      gear_restart = MASK_ALL;
    end else if (state_change) begin
      case (state_next)
        SEQ_ECHO_TRAIN, SEQ_HOLDOVER: gear_restart = MASK_EC | MASK_BW;
        SEQ_SEARCH: gear_restart = MASK_TR;
        SEQ_ACQ_BLIND: gear_restart = MASK_FFE | MASK_DFE | MASK_AGC | MASK_TR;
        SEQ_ACQ_DD: gear_restart = MASK_FFE | MASK_DFE | MASK_AGC | MASK_BW;
        SEQ_RESUME: gear_restart = MASK_BW;
        SEQ_QUALIFY: gear_restart = MASK_EC | MASK_BW;
        default: gear_restart = '0;
      endcase
    end
  end

  // Enables the output register for the coming cycle, so rx_valid is aligned with the state
  assign output_enable = (state_next == SEQ_LINK_UP) || (state_next == SEQ_MANUAL);

  assign mse_preset = training_start || (state_change && (state_next == SEQ_QUALIFY));

  // Manual link flag
  always_comb begin
    manual_link_next = 1'b0;
    if (state_next == SEQ_MANUAL && state == SEQ_MANUAL) begin
      if (!manual_link) begin
        manual_link_next = qual_hit;
      end else begin
        manual_link_next = !(loss_hit || buffer_full);
      end
    end
  end

  // State and window registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      phase_found <= 1'b0;
      role_q <= 1'b0;
      train_valid <= 1'b0;
      train_role <= 1'b0;
      done_q <= 1'b0;
      echo_quiet <= 1'b0;
      quiet_timer <= '0;
      state_timer <= '0;
      manual_link <= 1'b0;
      resume_armed <= 1'b0;
      wait_armed <= 1'b0;
    end else begin
      state <= state_next;
      phase_found <= phase_found_next;
      manual_link <= manual_link_next;
      resume_armed <= (state == SEQ_RESUME) && (resume_armed || !tx_active);
      if (training_start) begin
        wait_armed <= !retrain;
      end else begin
        wait_armed <= (state == SEQ_WAIT) && (wait_armed || !tx_active);
      end

      // Only training starts count for the cold-start decision. A manual entry just sets the role in use.
      if (training_start || manual_enter) begin
        role_q <= role_master;
      end
      if (training_start) begin
        train_role  <= role_master;
        train_valid <= 1'b1;
      end

      if (state_change || training_start) begin
        done_q <= 1'b0;
      end else if (done_now) begin
        done_q <= 1'b1;
      end

      // The ACQ timeout covers blind and decision-directed acquisition together
      if ((state_change || training_start) &&
          !(state == SEQ_ACQ_BLIND && state_next == SEQ_ACQ_DD)) begin
        state_timer <= '0;
      end else if (!done_q && (state_timer != '1)) begin
        state_timer <= state_timer + 1'b1;
      end

      // Quiet residual once the average has settled on the trained echo
      // The average decays on the silent line while our transmitter is off or sends zeros, so a low energy
      // counts only while echo_fed shows that enough nonzero symbols have fed the average. A short average
      // of a long residual swings well beyond a factor of two on random symbols, so the hold-off also
      // restarts after every cycle in which the energy was not low.
      if (training_start ||
          (state_change && (state_next == SEQ_ECHO_TRAIN || state_next == SEQ_HOLDOVER))) begin
        echo_quiet <= 1'b0;
      end else if ((state == SEQ_ECHO_TRAIN || state == SEQ_HOLDOVER) && tx_active && echo_fed &&
                   energy_low && (quiet_timer >= quiet_holdoff)) begin
        echo_quiet <= 1'b1;
      end

      if (training_start || state_change || !tx_active || !energy_low) begin
        quiet_timer <= '0;
      end else if (quiet_timer != '1) begin
        quiet_timer <= quiet_timer + 1'b1;
      end
    end
  end

  // Registered outputs
  // clear_int also pulses with every failure, so that a training that failed never hands its frequency
  // to the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      modes <= {NUM_LOOPS{MODE_HOLD}};
      loop_restart <= '0;
      cold_start <= 1'b0;
      clear_int <= 1'b0;
      link_ok <= 1'b0;
      fail_event <= '0;
      link_up_event <= 1'b0;
      link_loss_event <= 1'b0;
      retrain_event <= 1'b0;
      retrain_busy <= 1'b0;
    end else begin
      modes <= modes_next;
      loop_restart <= training_start ? (cold ? MASK_ALL : MASK_WARM) & ~MASK_TR : '0;
      cold_start <= training_start && cold;
      clear_int <= (state_change && (state_next == SEQ_ECHO_TRAIN) && phase_found_next) ||
          (fail_next != '0);
      link_ok <= (state_next == SEQ_LINK_UP) || manual_link_next;
      fail_event <= fail_next;
      link_up_event <= (state_change && (state_next == SEQ_LINK_UP)) ||
          (manual_link_next && !manual_link);
      link_loss_event <= (state_change && (state_next == SEQ_LOSS)) ||
          (manual_link && !manual_link_next && (state_next == SEQ_MANUAL));
      retrain_event <= retrain;
      retrain_busy <= !(state_next inside {SEQ_IDLE, SEQ_LINK_UP, SEQ_MANUAL});
    end
  end

endmodule

// Coarse phase search of the master.
// The code visits 16 phases (4, 12, ..., 124) in rising order without crossing the
// wrap. At each phase we sum x^2 of search_dwell valid samples taken at that code and
// keep the largest sum (the first wins a tie). The code then walks to the winner and
// done pulses when it gets there.
module dfy_tr_search
  import dfy_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enable,
    input  logic                                hold,
    input  logic        [TR_SEARCH_DWELL_W-1:0] dwell,
    input  logic                                sample_valid,
    input  logic signed [              X_W-1:0] sample_data,
    input  logic        [             PI_W-1:0] pi_code,
    output logic        [             PI_W-1:0] target_code,
    output logic                                done,
    output logic                                sat_event
);

  localparam int unsigned PHASE_COUNT = 16;
  localparam int unsigned PHASE_IDX_W = $clog2(PHASE_COUNT);
  localparam logic [PI_W-1:0] PHASE_STEP = PI_W'(PI_STEPS / PHASE_COUNT);
  localparam logic [PI_W-1:0] PHASE_FIRST = PI_W'(PI_STEPS / PHASE_COUNT / 2);
  localparam int unsigned ENERGY_LAT = 2;
  localparam int unsigned SETTLE_CYCLES = LAT_AFE_NOMINAL + LAT_FE + ENERGY_LAT;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned SQUARE_W = 2 * X_W;
  localparam int unsigned ENERGY_W = 32;
  localparam int unsigned COUNT_W = TR_SEARCH_DWELL_W;
  localparam logic [ENERGY_W-1:0] ENERGY_MAX = '1;

  typedef enum logic [2:0] {
    SEARCH_IDLE   = 3'd0,
    SEARCH_WALK   = 3'd1,
    SEARCH_SETTLE = 3'd2,
    SEARCH_DWELL  = 3'd3,
    SEARCH_JUDGE  = 3'd4,
    SEARCH_FINAL  = 3'd5,
    SEARCH_DONE   = 3'd6
  } search_state_e;

  search_state_e                   state;
  logic          [PHASE_IDX_W-1:0] phase_index;
  logic          [       PI_W-1:0] phase_code;
  logic          [   SETTLE_W-1:0] settle_count;
  logic          [    COUNT_W-1:0] dwell_count;
  logic          [   ENERGY_W-1:0] energy;
  logic          [   ENERGY_W-1:0] best_energy;
  logic          [       PI_W-1:0] best_code;

  logic          [        X_W-1:0] magnitude_q;
  logic                            magnitude_valid;
  logic          [   SQUARE_W-1:0] square_q;
  logic                            square_valid;
  logic          [     ENERGY_W:0] energy_sum;
  logic                            accumulate;
  logic                            last_sample;
  logic                            new_best;

  // Squared sample, registered on both sides of the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_q     <= '0;
      magnitude_valid <= 1'b0;
      square_q        <= '0;
      square_valid    <= 1'b0;
    end else begin
      magnitude_q     <= sample_data[X_W-1] ? X_W'(-sample_data) : X_W'(sample_data);
      magnitude_valid <= sample_valid;
      square_q        <= magnitude_q * magnitude_q;
      square_valid    <= magnitude_valid;
    end
  end

  assign accumulate  = enable && !hold && (state == SEARCH_DWELL) && square_valid;
  assign energy_sum  = (ENERGY_W + 1)'(energy) + (ENERGY_W + 1)'(square_q);
  assign last_sample = (COUNT_W + 1)'(dwell_count) + 1'b1 >= (COUNT_W + 1)'(dwell);
  assign new_best    = (phase_index == '0) || (energy > best_energy);

  // Sweep control
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state        <= SEARCH_IDLE;
      phase_index  <= '0;
      phase_code   <= PHASE_FIRST;
      settle_count <= '0;
      dwell_count  <= '0;
      energy       <= '0;
      best_energy  <= '0;
      best_code    <= PHASE_FIRST;
      done         <= 1'b0;
      sat_event    <= 1'b0;
    end else begin
      done      <= 1'b0;
      sat_event <= 1'b0;
      if (!hold) begin
        case (state)
          SEARCH_IDLE: begin
            phase_index <= '0;
            phase_code  <= PHASE_FIRST;
            state       <= SEARCH_WALK;
          end

          SEARCH_WALK: begin
            if (pi_code == phase_code) begin
              settle_count <= SETTLE_W'(SETTLE_CYCLES);
              state        <= SEARCH_SETTLE;
            end
          end

          SEARCH_SETTLE: begin
            settle_count <= settle_count - 1'b1;
            if (settle_count == SETTLE_W'(1)) begin
              dwell_count <= '0;
              energy      <= '0;
              state       <= SEARCH_DWELL;
            end
          end

          SEARCH_DWELL: begin
            if (accumulate) begin
              if (energy_sum > (ENERGY_W + 1)'(ENERGY_MAX)) begin
                energy    <= ENERGY_MAX;
                sat_event <= 1'b1;
              end else begin
                energy <= ENERGY_W'(energy_sum);
              end
              dwell_count <= dwell_count + 1'b1;
              if (last_sample) state <= SEARCH_JUDGE;
            end
          end

          SEARCH_JUDGE: begin
            if (new_best) begin
              best_energy <= energy;
              best_code   <= phase_code;
            end
            if (phase_index == PHASE_IDX_W'(PHASE_COUNT - 1)) begin
              phase_code <= new_best ? phase_code : best_code;
              state      <= SEARCH_FINAL;
            end else begin
              phase_index <= phase_index + 1'b1;
              phase_code  <= phase_code + PHASE_STEP;
              state       <= SEARCH_WALK;
            end
          end

          SEARCH_FINAL: begin
            if (pi_code == phase_code) begin
              done  <= 1'b1;
              state <= SEARCH_DONE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  assign target_code = (state == SEARCH_IDLE) ? pi_code : phase_code;

endmodule

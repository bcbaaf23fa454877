// Local transmit activity, transmit density and far-end energy after echo subtraction.
// The transmitter counts as active for TX_ACTIVE_WINDOW clocks after its last nonzero symbol. The energy and
// the density are leaky averages with one shift and one clear, of the squared residual in ADC LSB^2 and of
// the share of nonzero symbols, and both restart from zero once the transmitter has been off for
// SETTLE_CYCLES. echo_fed is high once the density has been above one half in each of the last SETTLE_CYCLES
// cycles, and the energy then holds at least half the echo of a transmitter that never sends 0.
module dfy_seq_activity
  import dfy_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  sym_t                       tx_symbol,
    input  logic signed [SAMPLE_W-1:0] residual,
    input  logic        [         3:0] average_shift,
    output logic                       tx_active,
    output logic                       tx_settled,
    output logic                       echo_fed,
    output logic        [   MSE_W-1:0] energy,
    output logic                       energy_overflow
);

  localparam int unsigned SETTLE_CYCLES = 128;
  localparam int unsigned ACTIVE_W = $clog2(TX_ACTIVE_WINDOW + 1);
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  // A nonzero symbol adds 32 to the density, so 16 is a share of one half. The truncated decay keeps the
  // average less than one unit above the exact one, so an output above 16 means more than one half.
  localparam int unsigned DENSITY_W = 6;
  localparam logic [DENSITY_W-1:0] DENSITY_ONE = DENSITY_W'(32);
  localparam logic [DENSITY_W-1:0] DENSITY_HALF = DENSITY_W'(16);
  localparam logic [MSE_W-1:0] ENERGY_MAX = '1;

  logic                       tx_nonzero;
  logic        [ACTIVE_W-1:0] active_count;
  logic        [ACTIVE_W-1:0] active_count_next;
  logic        [SETTLE_W-1:0] off_count;
  logic                       settle_reached;
  logic signed [SAMPLE_W-1:0] residual_q;
  logic        [SQUARE_W-1:0] square_q;
  logic        [SQUARE_W-1:0] square_lsb;
  logic        [   MSE_W-1:0] energy_sample;
  logic        [DENSITY_W-1:0] density;
  logic                       density_overflow;
  logic        [SETTLE_W-1:0] fed_count;
  logic                       unused_density;

  // Transmit activity
  assign tx_nonzero = (tx_symbol == SYM_POS) || (tx_symbol == SYM_NEG);

  always_comb begin
    if (tx_nonzero) begin
      active_count_next = ACTIVE_W'(TX_ACTIVE_WINDOW);
    end else if (active_count != '0) begin
      active_count_next = active_count - 1'b1;
    end else begin
      active_count_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_count <= '0;
      tx_active <= 1'b0;
    end else begin
      active_count <= active_count_next;
      tx_active <= active_count_next != '0;
    end
  end

  // Settle time after the transmitter stops
  assign settle_reached = !tx_active && (off_count == SETTLE_W'(SETTLE_CYCLES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      off_count <= '0;
    end else if (tx_active) begin
      off_count <= '0;
    end else if (off_count != SETTLE_W'(SETTLE_CYCLES)) begin
      off_count <= off_count + 1'b1;
    end
  end

  assign tx_settled = off_count == SETTLE_W'(SETTLE_CYCLES);

  // Residual square, multiplier alone in its cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual_q <= '0;
      square_q   <= '0;
    end else begin
      residual_q <= residual;
      square_q   <= SQUARE_W'(residual_q * residual_q);
    end
  end

  // Quarter-LSB square to ADC LSB^2
  assign square_lsb = square_q >> (2 * SAMPLE_FRAC);
  assign energy_sample = (|square_lsb[SQUARE_W-1:MSE_W]) ? ENERGY_MAX : square_lsb[MSE_W-1:0];

  dfy_seq_average #(
      .WIDTH(MSE_W)
  ) u_energy (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (1'b1),
      .sample    (energy_sample),
      .shift     (average_shift),
      .preset_max(1'b0),
      .clear     (settle_reached),
      .average   (energy),
      .overflow  (energy_overflow)
  );

  // Transmit density and the run of cycles with more than half of the symbols nonzero
  // With samples of 0 and 32 the accumulator stays below 33 x 2^s, so the density never overflows
  dfy_seq_average #(
      .WIDTH(DENSITY_W)
  ) u_density (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (1'b1),
      .sample    (tx_nonzero ? DENSITY_ONE : '0),
      .shift     (average_shift),
      .preset_max(1'b0),
      .clear     (settle_reached),
      .average   (density),
      .overflow  (density_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fed_count <= '0;
    end else if (density <= DENSITY_HALF) begin
      fed_count <= '0;
    end else if (fed_count != SETTLE_W'(SETTLE_CYCLES)) begin
      fed_count <= fed_count + 1'b1;
    end
  end

  assign echo_fed = fed_count == SETTLE_W'(SETTLE_CYCLES);
  assign unused_density = density_overflow;

endmodule

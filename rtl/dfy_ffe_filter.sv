// FFE datapath. A delay line of valid samples feeds one registered
// multiplier per tap, and a two-stage adder tree (groups of four, then the
// group sums) produces the saturated Z output four clocks after the sample.
module dfy_ffe_filter
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = FFE_TAPS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sample_valid,
    input  logic signed [       X_W-1:0] sample_data,
    input  logic signed [FFE_COEF_W-1:0] coef        [TAPS],
    output logic                         eq_valid,
    output logic signed [       Z_W-1:0] eq_data
);

  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS = (TAPS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned PRODUCT_W = X_W + FFE_COEF_W;
  localparam int unsigned GROUP_W = PRODUCT_W + $clog2(GROUP_SIZE);
  localparam int unsigned TOTAL_W = GROUP_W + $clog2(GROUPS + 1);
  localparam int unsigned OUT_SHIFT = FFE_COEF_FRAC - Z_FRAC;
  localparam int unsigned SCALED_W = TOTAL_W - OUT_SHIFT;
  localparam logic signed [SCALED_W-1:0] Z_MAX = (SCALED_W'(1) <<< (Z_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] Z_MIN = -(SCALED_W'(1) <<< (Z_W - 1));
  localparam int unsigned PIPE_DEPTH = LAT_FFE_PIPE;

  logic signed [X_W-1:0] line_q[TAPS];
  logic signed [PRODUCT_W-1:0] product_q[TAPS];
  logic signed [GROUP_W-1:0] group_q[GROUPS];
  logic signed [Z_W-1:0] eq_q;
  logic [PIPE_DEPTH-1:0] valid_q;

  logic signed [GROUP_W-1:0] group_sum[GROUPS];
  logic signed [TOTAL_W-1:0] total_sum;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [Z_W-1:0] eq_saturated;

  // delay line, advances on valid samples only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        line_q[tap] <= '0;
      end
    end else if (sample_valid) begin
      line_q[0] <= sample_data;
      for (int tap = 1; tap < TAPS; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
    end
  end

  // tap multipliers, registered on both sides
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_q[tap] <= '0;
      end
    end else begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_q[tap] <= PRODUCT_W'(line_q[tap]) * PRODUCT_W'(coef[tap]);
      end
    end
  end

  // group sums
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_sum[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        if (group * GROUP_SIZE + member < TAPS) begin
          group_sum[group] += GROUP_W'(product_q[group*GROUP_SIZE+member]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= '0;
      end
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= group_sum[group];
      end
    end
  end

  // total, scale to Z, saturate
  always_comb begin
    total_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_sum += TOTAL_W'(group_q[group]);
    end
    scaled = SCALED_W'(total_sum >>> OUT_SHIFT);
    if (scaled > Z_MAX) begin
      eq_saturated = Z_W'(Z_MAX);
    end else if (scaled < Z_MIN) begin
      eq_saturated = Z_W'(Z_MIN);
    end else begin
      eq_saturated = Z_W'(scaled);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_q <= '0;
      valid_q <= '0;
    end else begin
      eq_q <= eq_saturated;
      valid_q <= {valid_q[PIPE_DEPTH-2:0], sample_valid};
    end
  end

  assign eq_valid = valid_q[PIPE_DEPTH-1];
  assign eq_data  = eq_q;

endmodule

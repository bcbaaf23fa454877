// Slew limiter progress and hold rules, the simulation side of its proof
module dfy_tr_slew_formal_chk
  import dfy_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            dsp_rst_n,
    input logic [PI_W-1:0] target_code,
    input logic            linear_walk,
    input logic            one_way_en,
    input logic            one_way_up,
    input logic            hysteresis_en,
    input logic [PI_W-1:0] hysteresis,
    input logic [PI_W-1:0] code_next,
    input logic [PI_W-1:0] pi_code
);

  localparam logic [PI_W-1:0] CodeMax = PI_W'(PI_STEPS - 1);
  localparam logic [PI_W-1:0] HalfTurn = PI_W'(PI_STEPS / 2);
  localparam int unsigned SHORT_BOUND = PI_STEPS / 2;
  localparam int unsigned LINEAR_BOUND = PI_STEPS - 1;
  localparam int unsigned RUN_W = PI_W + 1;

  typedef struct packed {
    logic [PI_W-1:0] target_code;
    logic            linear_walk;
    logic            one_way_en;
    logic            one_way_up;
    logic            hysteresis_en;
    logic [PI_W-1:0] hysteresis;
  } setting_t;

  logic unit_run;
  setting_t setting;
  setting_t held;
  logic [RUN_W-1:0] run;

  assign unit_run = rst_n && dsp_rst_n;
  assign setting  = '{target_code, linear_walk, one_way_en, one_way_up, hysteresis_en, hysteresis};

  // Run of cycles with the same target and settings
  always_ff @(posedge clk) begin
    held <= setting;
    if (!unit_run) begin
      run <= '0;
    end else if (run == '0 || setting == held) begin
      if (run != '1) run <= run + 1'b1;
    end else begin
      run <= RUN_W'(1);
    end
  end

  // Distance to the held target, the way the limiter walks
  logic [PI_W-1:0] distance;
  logic [PI_W-1:0] magnitude;
  logic upward;
  logic crossing;
  logic settled;
  logic [RUN_W-1:0] bound;

  assign distance = held.target_code - pi_code;

  always_comb begin
    if (held.linear_walk) begin
      upward = held.target_code >= pi_code;
    end else begin
      upward = distance <= HalfTurn;
    end
    magnitude = upward ? distance : -distance;
    crossing = upward ? pi_code == CodeMax : pi_code == '0;
    settled = magnitude == '0 ||
        (held.one_way_en && upward != held.one_way_up) ||
        (held.hysteresis_en && crossing && magnitude <= held.hysteresis);
    bound = RUN_W'(held.linear_walk ? LINEAR_BOUND : SHORT_BOUND);
  end

  // A held target is reached, or a hold rule keeps the code, within 64 (127 straight) clocks
  a_progress :
  assert property (@(posedge clk) disable iff (!unit_run) run >= bound |-> settled)
  else
    $error(
        "pi_code %0d not settled at target %0d after %0d clocks", pi_code, held.target_code, run
    );

  a_hold_rule :
  assert property (@(posedge clk) disable iff (!unit_run)
      setting == held |-> (code_next == pi_code) == settled);

  a_reset_load :
  assert property (@(posedge clk) !rst_n |=> pi_code == '0);

  c_held_at_wrap :
  cover property (@(posedge clk) disable iff (!unit_run) settled && crossing && magnitude != '0);

endmodule

// Slew limiter and slip detector for the phase-interpolator code.
// The code steps at most once per clock toward its target, the short way round, or
// the straight way during the coarse search. In the master's TRACK it holds at 127 or 0
// until the target is more than the hysteresis beyond the wrap, and in the slave's
// full-duplex tracking it never steps against a large frequency. A master crossing pulses
// slip_fwd or slip_bwd. Only rst_n loads the code.
module dfy_tr_slew
  import dfy_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            dsp_rst_n,
    input  logic            role_master,
    input  logic [PI_W-1:0] target_code,
    input  logic            linear_walk,
    input  logic            one_way_en,
    input  logic            one_way_up,
    input  logic            hysteresis_en,
    input  logic [PI_W-1:0] hysteresis,
    output logic [PI_W-1:0] code_next,
    output logic [PI_W-1:0] pi_code,
    output logic            slip_fwd,
    output logic            slip_bwd,
    output logic            code_held
);

  localparam logic [PI_W-1:0] PI_RESET_CODE = '0;
  localparam logic [PI_W-1:0] CODE_MAX = PI_W'(PI_STEPS - 1);
  localparam logic [PI_W-1:0] HALF_TURN = PI_W'(PI_STEPS / 2);

  logic [PI_W-1:0] distance;
  logic [PI_W-1:0] magnitude;
  logic            want_up;
  logic            want_down;
  logic            crossing;
  logic            hold_one_way;
  logic            hold_wrap;
  logic            move_up;
  logic            move_down;

  // Step direction
  assign distance = target_code - pi_code;

  always_comb begin
    if (linear_walk) begin
      want_up   = target_code > pi_code;
      want_down = target_code < pi_code;
    end else begin
      want_up   = (distance != '0) && (distance <= HALF_TURN);
      want_down = distance > HALF_TURN;
    end
  end

  assign magnitude = want_down ? -distance : distance;

  // Wrap hysteresis and one-way rule
  assign crossing = (want_up && (pi_code == CODE_MAX)) || (want_down && (pi_code == '0));
  assign hold_wrap = hysteresis_en && crossing && (magnitude <= hysteresis);
  assign hold_one_way = one_way_en && (one_way_up ? want_down : want_up);
  assign move_up = want_up && !hold_one_way && !hold_wrap;
  assign move_down = want_down && !hold_one_way && !hold_wrap;

  always_comb begin
    if (!rst_n) code_next = PI_RESET_CODE;
    else if (!dsp_rst_n) code_next = pi_code;
    else if (move_up) code_next = pi_code + 1'b1;
    else if (move_down) code_next = pi_code - 1'b1;
    else code_next = pi_code;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pi_code <= PI_RESET_CODE;
    else pi_code <= code_next;
  end

  // Slip pulses and held-code flag
  always_ff @(posedge clk) begin
    if (!rst_n || !dsp_rst_n) begin
      slip_fwd  <= 1'b0;
      slip_bwd  <= 1'b0;
      code_held <= 1'b0;
    end else begin
      slip_fwd  <= role_master && move_up && (pi_code == CODE_MAX);
      slip_bwd  <= role_master && move_down && (pi_code == '0);
      code_held <= (want_up || want_down) && !move_up && !move_down;
    end
  end

endmodule

// Slew limiter and slip pulses for any target sequence
module dfy_tr_slew_formal
  import dfy_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            dsp_rst_n,
    input logic            role_master,
    input logic [PI_W-1:0] target_code,
    input logic            linear_walk,
    input logic            one_way_en,
    input logic            one_way_up,
    input logic            hysteresis_en,
    input logic [PI_W-1:0] hysteresis
);

  localparam logic [PI_W-1:0] CodeMax = PI_W'(PI_STEPS - 1);
  localparam logic [PI_W-1:0] HalfTurn = PI_W'(PI_STEPS / 2);
  localparam int unsigned SHORT_BOUND = PI_STEPS / 2;
  localparam int unsigned LINEAR_BOUND = PI_STEPS - 1;
  localparam int unsigned RUN_W = PI_W + 1;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Design under proof
  logic [PI_W-1:0] code_next;
  logic [PI_W-1:0] pi_code;
  logic            slip_fwd;
  logic            slip_bwd;
  logic            code_held;

  dfy_tr_slew u_slew (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsp_rst_n    (dsp_rst_n),
      .role_master  (role_master),
      .target_code  (target_code),
      .linear_walk  (linear_walk),
      .one_way_en   (one_way_en),
      .one_way_up   (one_way_up),
      .hysteresis_en(hysteresis_en),
      .hysteresis   (hysteresis),
      .code_next    (code_next),
      .pi_code      (pi_code),
      .slip_fwd     (slip_fwd),
      .slip_bwd     (slip_bwd),
      .code_held    (code_held)
  );

  // Previous cycle
  logic            rst_q;
  logic            dsp_rst_q;
  logic            master_q;
  logic [PI_W-1:0] code_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    dsp_rst_q <= dsp_rst_n;
    master_q <= role_master;
    code_q <= pi_code;
  end

  logic [PI_W-1:0] step;
  logic            wrap_fwd;
  logic            wrap_bwd;

  assign step = pi_code - code_q;
  assign wrap_fwd = code_q == CodeMax && pi_code == '0;
  assign wrap_bwd = code_q == '0 && pi_code == CodeMax;

  // Run of cycles with the same target and settings, out of both resets
  typedef struct packed {
    logic [PI_W-1:0] target_code;
    logic            linear_walk;
    logic            one_way_en;
    logic            one_way_up;
    logic            hysteresis_en;
    logic [PI_W-1:0] hysteresis;
  } setting_t;

  setting_t setting;
  setting_t held;
  logic [RUN_W-1:0] run;

  assign setting = '{target_code, linear_walk, one_way_en, one_way_up, hysteresis_en, hysteresis};

  always_ff @(posedge clk) begin
    held <= setting;
    if (!rst_n || !dsp_rst_n) begin
      run <= '0;
    end else if (run == '0 || setting == held) begin
      if (run != '1) run <= run + 1'b1;
    end else begin
      run <= RUN_W'(1);
    end
  end

  // Distance to the held target, the way the limiter walks
  logic [ PI_W-1:0] distance;
  logic [ PI_W-1:0] magnitude;
  logic             upward;
  logic             crossing;
  logic             settled;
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

  always_comb begin
    if (started && rst_q) begin
      // One step modulo 128 per clock, none in soft reset
      assert (step == '0 || step == PI_W'(1) || step == '1);
      if (!dsp_rst_q) assert (step == '0);

      // Slips only in the master and only on a crossing
      if (slip_fwd) assert (master_q && dsp_rst_q && wrap_fwd);
      if (slip_bwd) assert (master_q && dsp_rst_q && wrap_bwd);
      if (master_q && wrap_fwd) assert (slip_fwd);
      if (master_q && wrap_bwd) assert (slip_bwd);
      if (!master_q) assert (!slip_fwd && !slip_bwd);
    end

    // Only the block reset loads the code
    if (started && !rst_q) assert (pi_code == '0);

    // Progress: a held target is reached, or a hold rule keeps the code, within the bound
    if (started && rst_n && dsp_rst_n) begin
      if (run >= bound) begin
        assert (settled);
        if (setting == held) assert (code_next == pi_code);
      end

      // The code holds exactly when a hold rule applies
      if (setting == held) assert ((code_next == pi_code) == settled);

      // Induction helper: every cycle of the run takes one step off the magnitude
      if (run != '0 && !settled) assert (RUN_W'(magnitude) + run <= bound);
    end
  end

endmodule

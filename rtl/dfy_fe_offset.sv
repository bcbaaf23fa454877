// ADC offset loop. The accumulator integrates the offset-corrected sample,
// so its top SAMPLE_W bits converge to the mean of the raw sample. The
// corrected sample comes from the front end's own register, which gives a
// loop delay of two samples.
module dfy_fe_offset
  import dfy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic signed     [SAMPLE_W-1:0] corrected,
    input  logic                           corrected_valid,
           dfy_loop_if.unit                loop,
    output logic signed     [SAMPLE_W-1:0] offset
);

  localparam int unsigned ACC_FRAC = OFS_ACC_W - SAMPLE_W;
  localparam int unsigned STEP_W = SAMPLE_W + ACC_FRAC + 1;

  logic signed [STEP_W-1:0] step;
  logic [OFS_ACC_W-1:0] acc;
  logic update;
  logic [WORD_W-1:0] read_data_q;

  assign update = (loop.mode != MODE_HOLD) && !loop.freeze && corrected_valid;

  dfy_loop_step #(
      .IN_W     (SAMPLE_W),
      .PRE_SHIFT(ACC_FRAC),
      .OUT_W    (STEP_W)
  ) u_step (
      .value(corrected),
      .shift(loop.shift),
      .step (step)
  );

  dfy_fe_accum #(
      .ACC_W     (OFS_ACC_W),
      .ACC_SIGNED(1'b1),
      .STEP_W    (STEP_W)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_value  ('0),
      .restart      (loop.restart),
      .restart_value('0),
      .force_valid  (loop.force_valid),
      .force_data   (loop.force_data),
      .update       (update),
      .step         (step),
      .acc          (acc),
      .sat_event    (loop.sat_event)
  );

  assign offset = acc[OFS_ACC_W-1-:SAMPLE_W];

  // live state readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= WORD_W'($signed(acc));
    end
  end

  assign loop.read_data = read_data_q;

endmodule

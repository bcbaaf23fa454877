// Front-end loop accumulator checks: saturation instead of wrap, priority
// of restart over force over update, and a held state otherwise
module dfy_fe_accum_chk
  import dfy_pkg::*;
#(
    parameter int unsigned ACC_W = 24,
    parameter bit ACC_SIGNED = 1'b1,
    parameter int unsigned STEP_W = 24,
    parameter bit STEP_SUBTRACT = 1'b0,
    parameter int unsigned FORCE_SHIFT = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic        [ ACC_W-1:0] restart_value,
    input logic                     force_valid,
    input logic        [WORD_W-1:0] force_data,
    input logic                     update,
    input logic signed [STEP_W-1:0] step,
    input logic        [ ACC_W-1:0] acc,
    input logic                     sat_event
);

  localparam longint ACC_MAX = ACC_SIGNED ? (64'sd1 <<< (ACC_W - 1)) - 1 : (64'sd1 <<< ACC_W) - 1;
  localparam longint ACC_MIN = ACC_SIGNED ? -(64'sd1 <<< (ACC_W - 1)) : 64'sd0;

  function automatic longint to_long(input logic [ACC_W-1:0] value);
    if (ACC_SIGNED) begin
      return longint'($signed(value));
    end
    return longint'($unsigned(value));
  endfunction

  function automatic longint clamp(input longint value);
    if (value > ACC_MAX) begin
      return ACC_MAX;
    end
    if (value < ACC_MIN) begin
      return ACC_MIN;
    end
    return value;
  endfunction

  longint acc_now;
  longint update_ideal;
  longint force_ideal;

  assign acc_now = to_long(acc);
  assign update_ideal = STEP_SUBTRACT ? to_long(
      acc
  ) - longint'(step) : to_long(
      acc
  ) + longint'(step);
  assign force_ideal = longint'($signed(force_data)) <<< FORCE_SHIFT;

  // restart wins, then force, then update
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> acc == $past(restart_value));

  a_restart_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !sat_event);

  a_force :
  assert property (@(posedge clk) disable iff (!rst_n) !restart && force_valid |=> acc_now == clamp(
      $past(force_ideal)
  ));

  a_force_sat_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    !restart && force_valid |=> sat_event == ($past(
      force_ideal
  ) != acc_now));

  // saturation, never a wrap
  a_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    !restart && !force_valid && update |=> acc_now == clamp(
      $past(update_ideal)
  ));

  a_update_sat_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    !restart && !force_valid && update |=> sat_event == ($past(
      update_ideal
  ) != acc_now));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !restart && !force_valid && !update |=> $stable(
      acc
  ) && !sat_event);

endmodule

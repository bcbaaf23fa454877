// One modport of the timing bundle on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_timing_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_timing_if bus,
    input loop_mode_e mode_in = loop_mode_e'(0),
    input logic [SHIFT_W-1:0] kp_shift_in = '0,
    input logic [SHIFT_W-1:0] ki_shift_in = '0,
    input logic clear_int_in = '0,
    input logic cold_start_in = '0,
    input logic role_master_in = '0,
    input logic freeze_in = '0,
    input logic [PI_W-1:0] pi_code_in = '0,
    input logic signed [FREQ_W-1:0] freq_in = '0,
    input logic search_done_in = '0,
    input logic slip_fwd_in = '0,
    input logic slip_bwd_in = '0,
    input logic sat_event_in = '0,
    output loop_mode_e mode_out,
    output logic [SHIFT_W-1:0] kp_shift_out,
    output logic [SHIFT_W-1:0] ki_shift_out,
    output logic clear_int_out,
    output logic cold_start_out,
    output logic role_master_out,
    output logic freeze_out,
    output logic [PI_W-1:0] pi_code_out,
    output logic signed [FREQ_W-1:0] freq_out,
    output logic search_done_out,
    output logic slip_fwd_out,
    output logic slip_bwd_out,
    output logic sat_event_out
);

  if (MODPORT == "tr") begin : g_tr
    assign bus.pi_code = pi_code_in;
    assign bus.freq = freq_in;
    assign bus.search_done = search_done_in;
    assign bus.slip_fwd = slip_fwd_in;
    assign bus.slip_bwd = slip_bwd_in;
    assign bus.sat_event = sat_event_in;
    assign mode_out = bus.mode;
    assign kp_shift_out = bus.kp_shift;
    assign ki_shift_out = bus.ki_shift;
    assign clear_int_out = bus.clear_int;
    assign cold_start_out = bus.cold_start;
    assign role_master_out = bus.role_master;
    assign freeze_out = bus.freeze;
    assign pi_code_out = '0;
    assign freq_out = '0;
    assign search_done_out = '0;
    assign slip_fwd_out = '0;
    assign slip_bwd_out = '0;
    assign sat_event_out = '0;
  end else if (MODPORT == "seq") begin : g_seq
    assign bus.mode = mode_in;
    assign bus.kp_shift = kp_shift_in;
    assign bus.ki_shift = ki_shift_in;
    assign bus.clear_int = clear_int_in;
    assign bus.cold_start = cold_start_in;
    assign bus.role_master = role_master_in;
    assign mode_out = loop_mode_e'(0);
    assign kp_shift_out = '0;
    assign ki_shift_out = '0;
    assign clear_int_out = '0;
    assign cold_start_out = '0;
    assign role_master_out = '0;
    assign freeze_out = '0;
    assign pi_code_out = '0;
    assign freq_out = '0;
    assign search_done_out = bus.search_done;
    assign slip_fwd_out = bus.slip_fwd;
    assign slip_bwd_out = bus.slip_bwd;
    assign sat_event_out = '0;
  end else if (MODPORT == "regs") begin : g_regs
    assign bus.freeze = freeze_in;
    assign mode_out = loop_mode_e'(0);
    assign kp_shift_out = '0;
    assign ki_shift_out = '0;
    assign clear_int_out = '0;
    assign cold_start_out = '0;
    assign role_master_out = bus.role_master;
    assign freeze_out = '0;
    assign pi_code_out = bus.pi_code;
    assign freq_out = bus.freq;
    assign search_done_out = '0;
    assign slip_fwd_out = bus.slip_fwd;
    assign slip_bwd_out = bus.slip_bwd;
    assign sat_event_out = bus.sat_event;
  end else if (MODPORT == "fe") begin : g_fe
    assign mode_out = loop_mode_e'(0);
    assign kp_shift_out = '0;
    assign ki_shift_out = '0;
    assign clear_int_out = '0;
    assign cold_start_out = '0;
    assign role_master_out = bus.role_master;
    assign freeze_out = '0;
    assign pi_code_out = '0;
    assign freq_out = '0;
    assign search_done_out = '0;
    assign slip_fwd_out = bus.slip_fwd;
    assign slip_bwd_out = bus.slip_bwd;
    assign sat_event_out = '0;
  end else if (MODPORT == "ec") begin : g_ec
    assign mode_out = loop_mode_e'(0);
    assign kp_shift_out = '0;
    assign ki_shift_out = '0;
    assign clear_int_out = '0;
    assign cold_start_out = '0;
    assign role_master_out = bus.role_master;
    assign freeze_out = '0;
    assign pi_code_out = '0;
    assign freq_out = '0;
    assign search_done_out = '0;
    assign slip_fwd_out = bus.slip_fwd;
    assign slip_bwd_out = bus.slip_bwd;
    assign sat_event_out = '0;
  end else begin : g_unknown
    $error("dfy_pnr_timing_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// One modport of the adaptation-loop bundle on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_loop_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_loop_if bus,
    input loop_mode_e mode_in = loop_mode_e'(0),
    input logic [SHIFT_W-1:0] shift_in = '0,
    input logic restart_in = '0,
    input logic freeze_in = '0,
    input logic force_valid_in = '0,
    input logic [COEF_IDX_W-1:0] force_index_in = '0,
    input logic [WORD_W-1:0] force_data_in = '0,
    input logic snap_req_in = '0,
    input logic [COEF_IDX_W-1:0] read_index_in = '0,
    input logic [WORD_W-1:0] read_data_in = '0,
    input logic sat_event_in = '0,
    output loop_mode_e mode_out,
    output logic [SHIFT_W-1:0] shift_out,
    output logic restart_out,
    output logic freeze_out,
    output logic force_valid_out,
    output logic [COEF_IDX_W-1:0] force_index_out,
    output logic [WORD_W-1:0] force_data_out,
    output logic snap_req_out,
    output logic [COEF_IDX_W-1:0] read_index_out,
    output logic [WORD_W-1:0] read_data_out,
    output logic sat_event_out
);

  if (MODPORT == "seq") begin : g_seq
    assign bus.mode = mode_in;
    assign bus.shift = shift_in;
    assign bus.restart = restart_in;
    assign mode_out = loop_mode_e'(0);
    assign shift_out = '0;
    assign restart_out = '0;
    assign freeze_out = bus.freeze;
    assign force_valid_out = '0;
    assign force_index_out = '0;
    assign force_data_out = '0;
    assign snap_req_out = '0;
    assign read_index_out = '0;
    assign read_data_out = '0;
    assign sat_event_out = '0;
  end else if (MODPORT == "regs") begin : g_regs
    assign bus.freeze = freeze_in;
    assign bus.force_valid = force_valid_in;
    assign bus.force_index = force_index_in;
    assign bus.force_data = force_data_in;
    assign bus.snap_req = snap_req_in;
    assign bus.read_index = read_index_in;
    assign mode_out = loop_mode_e'(0);
    assign shift_out = '0;
    assign restart_out = '0;
    assign freeze_out = '0;
    assign force_valid_out = '0;
    assign force_index_out = '0;
    assign force_data_out = '0;
    assign snap_req_out = '0;
    assign read_index_out = '0;
    assign read_data_out = bus.read_data;
    assign sat_event_out = bus.sat_event;
  end else if (MODPORT == "unit") begin : g_unit
    assign bus.read_data = read_data_in;
    assign bus.sat_event = sat_event_in;
    assign mode_out = bus.mode;
    assign shift_out = bus.shift;
    assign restart_out = bus.restart;
    assign freeze_out = bus.freeze;
    assign force_valid_out = bus.force_valid;
    assign force_index_out = bus.force_index;
    assign force_data_out = bus.force_data;
    assign snap_req_out = bus.snap_req;
    assign read_index_out = bus.read_index;
    assign read_data_out = '0;
    assign sat_event_out = '0;
  end else begin : g_unknown
    $error("dfy_pnr_loop_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

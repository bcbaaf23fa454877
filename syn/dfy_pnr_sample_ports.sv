// One modport of the front-end sample stream on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_sample_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_sample_if bus,
    input logic valid_in = '0,
    input logic signed [X_W-1:0] data_in = '0,
    input logic signed [Z_W-1:0] bw_slicer_in = '0,
    output logic valid_out,
    output logic signed [X_W-1:0] data_out,
    output logic signed [Z_W-1:0] bw_slicer_out
);

  if (MODPORT == "fe") begin : g_fe
    assign bus.valid = valid_in;
    assign bus.data = data_in;
    assign bus.bw_slicer = bw_slicer_in;
    assign valid_out = '0;
    assign data_out = '0;
    assign bw_slicer_out = '0;
  end else if (MODPORT == "ffe") begin : g_ffe
    assign valid_out = bus.valid;
    assign data_out = bus.data;
    assign bw_slicer_out = '0;
  end else if (MODPORT == "dfe") begin : g_dfe
    assign valid_out = '0;
    assign data_out = '0;
    assign bw_slicer_out = bus.bw_slicer;
  end else if (MODPORT == "tr") begin : g_tr
    assign valid_out = bus.valid;
    assign data_out = bus.data;
    assign bw_slicer_out = '0;
  end else if (MODPORT == "mon") begin : g_mon
    assign valid_out = bus.valid;
    assign data_out = bus.data;
    assign bw_slicer_out = bus.bw_slicer;
  end else begin : g_unknown
    $error("dfy_pnr_sample_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

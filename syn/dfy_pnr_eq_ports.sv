// One modport of the FFE output stream on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_eq_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_eq_if bus,
    input logic valid_in = '0,
    input logic signed [Z_W-1:0] data_in = '0,
    output logic valid_out,
    output logic signed [Z_W-1:0] data_out
);

  if (MODPORT == "src") begin : g_src
    assign bus.valid = valid_in;
    assign bus.data  = data_in;
    assign valid_out = '0;
    assign data_out  = '0;
  end else if (MODPORT == "dst") begin : g_dst
    assign valid_out = bus.valid;
    assign data_out  = bus.data;
  end else begin : g_unknown
    $error("dfy_pnr_eq_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

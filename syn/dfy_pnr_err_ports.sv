// One modport of the error bus on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_err_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_err_if bus,
    input logic valid_in = '0,
    input sym_t decision_in = sym_t'(0),
    input logic signed [Z_W-1:0] slicer_in_in = '0,
    input logic signed [ERR_W-1:0] error_in = '0,
    output logic valid_out,
    output sym_t decision_out,
    output logic signed [Z_W-1:0] slicer_in_out,
    output logic signed [ERR_W-1:0] error_out
);

  if (MODPORT == "src") begin : g_src
    assign bus.valid = valid_in;
    assign bus.decision = decision_in;
    assign bus.slicer_in = slicer_in_in;
    assign bus.error = error_in;
    assign valid_out = '0;
    assign decision_out = sym_t'(0);
    assign slicer_in_out = '0;
    assign error_out = '0;
  end else if (MODPORT == "sink") begin : g_sink
    assign valid_out = bus.valid;
    assign decision_out = bus.decision;
    assign slicer_in_out = bus.slicer_in;
    assign error_out = bus.error;
  end else begin : g_unknown
    $error("dfy_pnr_err_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

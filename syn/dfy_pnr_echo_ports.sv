// One modport of the echo path on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_echo_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_echo_if bus,
    input logic signed [SAMPLE_W-1:0] estimate_in = '0,
    input logic signed [SAMPLE_W-1:0] residual_in = '0,
    output logic signed [SAMPLE_W-1:0] estimate_out,
    output logic signed [SAMPLE_W-1:0] residual_out
);

  if (MODPORT == "ec") begin : g_ec
    assign bus.estimate = estimate_in;
    assign estimate_out = '0;
    assign residual_out = bus.residual;
  end else if (MODPORT == "fe") begin : g_fe
    assign bus.residual = residual_in;
    assign estimate_out = bus.estimate;
    assign residual_out = '0;
  end else if (MODPORT == "mon") begin : g_mon
    assign estimate_out = bus.estimate;
    assign residual_out = bus.residual;
  end else begin : g_unknown
    $error("dfy_pnr_echo_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

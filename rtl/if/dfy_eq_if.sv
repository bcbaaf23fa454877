// FFE output stream into the DFE and slicer
interface dfy_eq_if;
  import dfy_pkg::*;

  logic                  valid;
  logic signed [Z_W-1:0] data;

  modport src(output valid, output data);
  modport dst(input valid, input data);
endinterface

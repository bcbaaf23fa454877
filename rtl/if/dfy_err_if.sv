// Error bus from the slicer to every adaptation loop
interface dfy_err_if;
  import dfy_pkg::*;

  logic                    valid;
  sym_t                    decision;
  logic signed [Z_W-1:0]   slicer_in;
  logic signed [ERR_W-1:0] error;

  modport src(output valid, output decision, output slicer_in, output error);
  modport sink(input valid, input decision, input slicer_in, input error);
endinterface

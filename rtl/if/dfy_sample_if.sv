// Front-end output stream: AGC output samples and the slicer-side wander correction
interface dfy_sample_if;
  import dfy_pkg::*;

  logic                  valid;
  logic signed [X_W-1:0] data;
  logic signed [Z_W-1:0] bw_slicer;

  modport fe(output valid, output data, output bw_slicer);
  modport ffe(input valid, input data);
  modport dfe(input bw_slicer);
  modport tr(input valid, input data);
  modport mon(input valid, input data, input bw_slicer);
endinterface

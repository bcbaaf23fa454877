// Echo path between the echo canceller and the front end
interface dfy_echo_if;
  import dfy_pkg::*;

  logic signed [SAMPLE_W-1:0] estimate;
  logic signed [SAMPLE_W-1:0] residual;

  modport ec(output estimate, input residual);
  modport fe(input estimate, output residual);
  modport mon(input estimate, input residual);
endinterface

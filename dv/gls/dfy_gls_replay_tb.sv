`timescale 1ns / 10ps
// Replay of an RTL trace on the synthesized top, compared cycle by cycle
module dfy_gls_replay_tb;
  import dfy_pkg::*;

  localparam int Fields = 17;

  logic clk = 1'b0;
  always #7.5 clk = ~clk;

  logic rst_n = 1'b0;
  logic role_master = 1'b0;
  logic [ADC_W-1:0] adc_data = '0;
  logic [1:0] tx_symbol = '0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  wire [PI_W-1:0] pi_code;
  wire [1:0] rx_symbol;
  wire rx_valid;
  wire link_ok;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  dfy_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .role_master(role_master),
      .adc_data(adc_data),
      .pi_code(pi_code),
      .tx_symbol(tx_symbol),
      .rx_symbol(rx_symbol),
      .rx_valid(rx_valid),
      .link_ok(link_ok),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Expected outputs from the trace
  logic [PI_W-1:0] rtl_pi_code;
  logic [1:0] rtl_rx_symbol;
  logic rtl_rx_valid;
  logic rtl_link_ok;
  logic [APB_DATA_W-1:0] rtl_prdata;
  logic rtl_pready;
  logic rtl_pslverr;
  logic rtl_irq;

  task automatic finish(input string verdict);
    $display("replay: %s", verdict);
    $finish;
  endtask

  task automatic compare(input string name, input logic [63:0] netlist, input logic [63:0] rtl,
                         input int cycle);
    if (netlist !== rtl)
      finish($sformatf("FAIL at cycle %0d: %s is %0h on the netlist, %0h in the RTL", cycle, name,
                       netlist, rtl));
  endtask

  // Inputs change at the falling edge and outputs are compared 1 ns later, away from the rising
  // edge, because the cell models have no delay.
  initial begin
    string trace_path;
    string line;
    string extra;
    int fd;
    int fields;
    int cycle;
    int min_cycles;
    bit reset_seen;
    int compared;

    cycle = 0;
    min_cycles = 0;
    reset_seen = 1'b0;
    compared = 0;
    if (!$value$plusargs("trace=%s", trace_path)) finish("FAIL no +trace= file");
    void'($value$plusargs("min_cycles=%d", min_cycles));
    fd = $fopen(trace_path, "r");
    if (fd == 0) finish({"FAIL cannot open ", trace_path});

    while ($fgets(line, fd) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%b %b %h %h %h %b %b %b %h %h %h %b %b %h %b %b %b %s", rst_n,
                       role_master, adc_data, tx_symbol, paddr, psel, penable, pwrite, pwdata,
                       rtl_pi_code, rtl_rx_symbol, rtl_rx_valid, rtl_link_ok, rtl_prdata,
                       rtl_pready, rtl_pslverr, rtl_irq, extra);
      if (fields != Fields)
        finish($sformatf("FAIL unparsed trace line at cycle %0d: %s", cycle, line));

      // Every output is compared from the cycle after the first reset edge
      #1;
      if (reset_seen) begin
        compare("rx_valid", 64'(rx_valid), 64'(rtl_rx_valid), cycle);
        compare("rx_symbol", 64'(rx_symbol), 64'(rtl_rx_symbol), cycle);
        compare("link_ok", 64'(link_ok), 64'(rtl_link_ok), cycle);
        compare("pi_code", 64'(pi_code), 64'(rtl_pi_code), cycle);
        compare("pready", 64'(pready), 64'(rtl_pready), cycle);
        compare("pslverr", 64'(pslverr), 64'(rtl_pslverr), cycle);
        compare("prdata", 64'(prdata), 64'(rtl_prdata), cycle);
        compare("irq", 64'(irq), 64'(rtl_irq), cycle);
        compared++;
      end
      if (rst_n === 1'b0) reset_seen = 1'b1;

      @(negedge clk);
      cycle++;
    end
    $fclose(fd);

    if (!reset_seen) finish("FAIL the trace never resets the block");
    if (compared < min_cycles)
      finish($sformatf("FAIL only %0d cycles compared, %0d wanted", compared, min_cycles));
    finish($sformatf("PASS, %0d cycles compared", compared));
  end

endmodule

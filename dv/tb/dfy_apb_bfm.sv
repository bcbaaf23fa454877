// APB3 master
module dfy_apb_bfm
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
#(
    parameter int unsigned READY_TIMEOUT = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  int unsigned transfer_count = 0;
  int unsigned wait_count = 0;
  int unsigned error_count = 0;
  logic last_error = 1'b0;
  bit chain_next = 1'b0;
  bit check_bus = 1'b1;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  end

  // Bus rules seen from the master side, from the first reset edge on
  bit reset_seen = 1'b0;
  always @(posedge clk) begin
    if (reset_seen && check_bus) begin
      if (pslverr === 1'b1 && pready !== 1'b1) fail("pslverr high without pready");
      if (prdata !== '0 && !(psel && penable && !pwrite && pready && !pslverr))
        fail($sformatf("prdata 0x%08h outside a read access phase", prdata));
    end
    if (!rst_n) reset_seen = 1'b1;
  end

  // Setup phase starts at the next edge; the caller is left just after the completing edge.
  // After back_to_back() the next transfer starts its setup phase in the cycle that follows the
  // completing edge of the previous one, with no idle cycle in between.
  task automatic transfer(input logic [APB_ADDR_W-1:0] addr, input logic write,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output logic error);
    int unsigned waits = 0;

    if (!chain_next) @(posedge clk);
    chain_next = 1'b0;
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? wdata : '0;
    psel <= 1'b1;
    penable <= 1'b0;

    @(posedge clk);
    penable <= 1'b1;

    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > READY_TIMEOUT)
        fail($sformatf(
             "APB %s 0x%03h: no pready within %0d cycles",
             write ? "write" : "read",
             addr,
             READY_TIMEOUT
             ));
    end

    rdata = prdata;
    error = pslverr;
    last_error = pslverr;
    if (pslverr) error_count++;
    psel <= 1'b0;
    penable <= 1'b0;
    transfer_count++;
    wait_count += waits;
  endtask

  task automatic back_to_back();
    chain_next = 1'b1;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    transfer(addr, 1'b1, data, unused, error);
    if (error !== expect_error)
      fail($sformatf(
           "APB write 0x%03h = 0x%08h: pslverr %0b, expected %0b", addr, data, error, expect_error
           ));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    logic error;
    transfer(addr, 1'b0, '0, data, error);
    if (error !== expect_error)
      fail($sformatf("APB read 0x%03h: pslverr %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected,
                             input logic [APB_DATA_W-1:0] mask = '1, input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] data;
    read(addr, data, expect_error);
    check_count++;
    if (((data ^ expected) & mask) != 0)
      fail($sformatf(
           "APB read 0x%03h = 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
  endtask

  // Read-modify-write of one field
  task automatic update(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] mask,
                        input logic [APB_DATA_W-1:0] value);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    write(addr, (data & ~mask) | (value & mask));
  endtask

endmodule

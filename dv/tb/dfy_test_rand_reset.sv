// Random initial state, reset, then traffic in the first cycle after reset
task automatic test_rand_reset();
  int fd;
  logic [31:0] data;

  fd = $fopen({out_folder, "outputs.txt"}, "w");
  role_master = 1'b1;
  u_phy.free_run(1'b1, 1'b0);
  // A quiet line, so that every counter must read 0 after the reset
  force adc_data = '0;

  // The bench starts in reset, and a code jump at power-up is absorbed like any reset edge
  wait_cycles(6);
  if (pi_code !== '0) fail($sformatf("pi_code %0d after reset, expected 0", pi_code));

  // APB setup phase in the first cycle with rst_n high
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    apb_read_expect(REG_ID, ID_VALUE);
  join
  cover_apb_first_cycle++;

  apb_read_expect(REG_CTRL, 32'(1 << CTRL_ENABLE));
  apb_read_expect(REG_IRQ_ENABLE, '0);
  apb_read_expect(REG_PI_CODE, '0);
  repeat (64) begin
    @(posedge clk);
    if (fd != 0) $fdisplay(fd, "%0d %0d %0d %0d %0d", pi_code, rx_valid, link_ok, irq, pready);
    if (^{pi_code, rx_valid, link_ok, irq, pready, pslverr} === 1'bx)
      fail("unknown output after reset");
  end
  if (fd != 0) $fclose(fd);

  // Every register back at its documented reset value, whatever the initial state
`ifdef DFY_HAVE_TEST_REGS
  regs_expect_reset_values();
`endif
endtask

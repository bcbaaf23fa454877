// Soft reset and rst_n in mid-traffic, PI force walks
task automatic setup_fixed_link();
  if (profile_path.len() == 0 || scenario_path.len() == 0) fail("needs +profile= and +scenario=");
  read_scenario(scenario_path);
  u_line.load_profile(profile_path);
  role_master = scenario_master;
  u_line.fe_offset_ui = scenario_fe_offset_ui;
  u_line.ppm = scenario_ppm;
  u_phy.free_run(1'b1, 1'b1);
  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
endtask

task automatic wait_code(input int code);
  int cycles = 0;
  while (pi_code != PI_W'(code)) begin
    @(posedge clk);
    cycles++;
    if (cycles > 2 * PI_STEPS) fail($sformatf("pi_code stuck at %0d, forced %0d", pi_code, code));
  end
endtask

task automatic expect_clean_run(input longint count, input string phase);
  u_monitor.start();
  wait_cycles(count);
  u_monitor.stop();
  if (!u_monitor.aligned) fail($sformatf("%s: receive stream never aligned", phase));
  if (u_monitor.errors != 0) fail($sformatf("%s: %0d symbol errors", phase, u_monitor.errors));
endtask

task automatic test_soft_reset();
  logic [PI_W-1:0] held_code;
  logic [31:0] ctrl_run;
  logic [31:0] data;

  setup_fixed_link();
  expect_clean_run(symbols, "before soft reset");
  ctrl_run  = 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE));

  // During soft reset
  held_code = pi_code;
  // Outputs are low from the first edge that sees the reset, one cycle after the write
  apb_write(REG_CTRL, ctrl_run | 32'(1 << CTRL_SOFT_RESET));
  repeat (2) @(posedge clk);
  if (rx_valid !== 1'b0 || link_ok !== 1'b0) fail("rx_valid or link_ok high in soft reset");
  apb_read_expect(REG_ID, ID_VALUE);
  apb_read_expect(REG_CTRL, ctrl_run | 32'(1 << CTRL_SOFT_RESET), 32'h7);
  apb_read(REG_EC_COEF_BASE, data, 1'b1);
  apb_write(REG_FFE_COEF_BASE, 32'd0, 1'b1);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT), 1'b1);
  apb_write(REG_CMD, 32'(1 << CMD_RETRAIN), 1'b1);
  repeat (200) begin
    @(posedge clk);
    if (pi_code !== held_code)
      fail($sformatf("pi_code moved from %0d to %0d in soft reset", held_code, pi_code));
    if (rx_valid !== 1'b0) fail("rx_valid high in soft reset");
  end

  // Access in the first cycle after soft reset
  apb_write(REG_CTRL, ctrl_run);
  apb.back_to_back();
  apb_read_expect(REG_CTRL, ctrl_run, 32'h7);
  cover_apb_first_cycle++;
  if (pi_code !== held_code) fail("pi_code moved when soft reset ended");

  configure_manual(scenario_ofs_mode != 0);
  wait_cycles(4 * EC_TAPS);
  expect_clean_run(symbols, "after soft reset");

  // rst_n in mid-traffic, access in the first cycle after it
  fork
    apply_reset(5);
    begin
      repeat (5) @(posedge clk);
      apb_read_expect(REG_ID, ID_VALUE);
    end
  join
  cover_apb_first_cycle++;
  if (pi_code !== '0) fail($sformatf("pi_code %0d after rst_n, expected 0", pi_code));
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
  expect_clean_run(symbols, "after rst_n");
endtask

// Every walk is checked by the clock generator, which fails on a step of more than one code
task automatic test_pi_force();
  int codes[4] = '{1, 40, 64, 100};
  logic [PI_W-1:0] held_code;

  setup_fixed_link();
  foreach (codes[i]) begin
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, codes[i]));
    wait_code(codes[i]);
    wait_cycles(100);
  end

  held_code = pi_code;
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
  wait_cycles(100);
  if (pi_code !== held_code) fail("pi_code moved in soft reset");
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  wait_cycles(100);
endtask

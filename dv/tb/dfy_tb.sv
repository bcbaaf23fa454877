// Dobsonfly-EQ top-level testbench
`timescale 1ps / 1fs

module dfy_tb
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
;

  localparam real PeriodPs = 15000.0;
  localparam int TicksPerUi = 128;

  // Run options
  string test = "fixed";
  string profile_path = "";
  string scenario_path = "";
  string out_folder = "./";
  longint symbols = 10000;
  int unsigned seed = 1;
  longint watchdog_cycles = 0;
  longint settle_cycles = 20000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic role_master = 1'b1;
  longint edge_tick = 0;
  longint edge_count = 0;
  logic [PI_W-1:0] clock_code = '0;
  logic reset_edge = 1'b1;
  realtime last_rise = 0;
  bit clock_checks = 1'b1;

  // DUT ports
  logic [ADC_W-1:0] adc_data;
  logic [PI_W-1:0] pi_code;
  sym_t tx_symbol;
  sym_t rx_symbol;
  logic rx_valid;
  logic link_ok;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic far_enable;
  real adc_echo;

  // Clock generation
  // The high phase is fixed, so the code is read after it has settled and the step of this edge
  // stretches or shortens the low phase. In the slave the edge time in ticks always moves with the
  // wrapped code step, so the clock phase equals the code. A reset jump is the exception in real
  // time: it keeps the nominal period, as if the clock generation absorbed it, but its ticks count.
  initial begin
    int code_step;
    forever begin
      reset_edge = !rst_n;
      clk = 1'b1;
      #(PeriodPs / 2.0);

      clk = 1'b0;
      code_step = int'(PI_W'(pi_code - clock_code));
      if (code_step >= TicksPerUi / 2) code_step -= TicksPerUi;
      if (!reset_edge && clock_checks && (code_step > 1 || code_step < -1))
        fail($sformatf("pi_code moved from %0d to %0d in one clock", clock_code, pi_code));
      clock_code = pi_code;
      if (role_master) code_step = 0;

      if (reset_edge) #(PeriodPs / 2.0);
      else #(PeriodPs / 2.0 + real'(code_step) * PeriodPs / TicksPerUi);
      edge_tick += TicksPerUi + code_step;
      edge_count++;
    end
  end

  always @(posedge clk) begin
    realtime period;
    period = $realtime - last_rise;
    if (!reset_edge && edge_count > 1 && clock_checks &&
        (period < PeriodPs * 127.0 / 128.0 - 0.01 || period > PeriodPs * 129.0 / 128.0 + 0.01))
      fail($sformatf("clock period %.3f ps out of range", period));
    last_rise = $realtime;
  end

  // Watchdog
  always @(posedge clk) begin
    if (watchdog_cycles > 0 && edge_count > watchdog_cycles)
      fail($sformatf("watchdog expired after %0d cycles", edge_count));
  end

  dfy_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .role_master(role_master),
      .adc_data   (adc_data),
      .pi_code    (pi_code),
      .tx_symbol  (tx_symbol),
      .rx_symbol  (rx_symbol),
      .rx_valid   (rx_valid),
      .link_ok    (link_ok),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq)
  );

  dfy_apb_bfm apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  dfy_line_model u_line (
      .clk        (clk),
      .role_master(role_master),
      .far_enable (far_enable),
      .pi_code    (pi_code),
      .tx_symbol  (tx_symbol),
      .edge_tick  (edge_tick),
      .adc_data   (adc_data),
      .adc_echo   (adc_echo)
  );

  dfy_phy_ctrl u_phy (
      .clk        (clk),
      .rst_n      (rst_n),
      .role_master(role_master),
      .link_ok    (link_ok),
      .tx_symbol  (tx_symbol),
      .far_enable (far_enable)
  );

  dfy_pcs_monitor u_monitor (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_symbol(rx_symbol),
      .rx_valid (rx_valid)
  );

  dfy_recorder u_recorder (
      .clk          (clk),
      .adc_data     (adc_data),
      .tx_symbol    (tx_symbol),
      .adc_echo     (adc_echo),
      .err_valid    (u_dut.err_bus.valid),
      .err_decision (u_dut.err_bus.decision),
      .err_slicer_in(u_dut.err_bus.slicer_in),
      .err_error    (u_dut.err_bus.error)
  );

  // Far-end symbols to the monitor
  longint far_forwarded = 0;
  always @(posedge clk) begin
    while (far_forwarded < u_line.far_count) begin
      u_monitor.add_far(u_line.far_symbol(far_forwarded));
      far_forwarded++;
    end
  end

  // Reset outputs
  // rx_valid, link_ok and irq must be low in every cycle that follows a reset edge, whatever the
  // initial state, and pready while rst_n stays low.
  logic after_reset_edge = 1'b0;
  always @(posedge clk) begin
    if (after_reset_edge && (rx_valid !== 1'b0 || link_ok !== 1'b0 || irq !== 1'b0))
      fail($sformatf("after a reset edge: rx_valid %b link_ok %b irq %b", rx_valid, link_ok, irq));
    if (after_reset_edge && reset_edge && pready !== 1'b0) fail("pready high in reset");
    after_reset_edge = reset_edge;
  end

  `include "dfy_scenario.svh"

  // Cover points
  longint cover_wrap_up = 0;
  longint cover_wrap_down = 0;
  longint cover_rx_gap = 0;
  longint cover_large_error = 0;
  longint cover_apb_first_cycle = 0;
  longint cover_decision_pair[3][3];
  longint cover_wrap_p200 = 0;
  longint cover_wrap_m200 = 0;
  longint cover_far_silent_echo = 0;
  bit echo_visit = 1'b0;
  bit echo_visit_far = 1'b0;
  bit echo_visit_trained = 1'b0;
  logic [PI_W-1:0] code_before = '0;
  logic rx_valid_before = 1'b0;
  logic rx_valid_twice_before = 1'b0;
  int decision_before = 0;

  initial foreach (cover_decision_pair[i, j]) cover_decision_pair[i][j] = 0;

  always @(posedge clk) begin
    int decision;
    if (rst_n) begin
      if (code_before == PI_W'(PI_STEPS - 1) && pi_code == '0) cover_wrap_up++;
      if (code_before == '0 && pi_code == PI_W'(PI_STEPS - 1)) cover_wrap_down++;
      if (rx_valid_twice_before && !rx_valid_before && rx_valid) cover_rx_gap++;
      if (code_before != pi_code && (code_before == '0 || pi_code == '0) &&
          (code_before == PI_W'(PI_STEPS - 1) || pi_code == PI_W'(PI_STEPS - 1))) begin
        if (u_line.ppm >= 200.0) cover_wrap_p200++;
        if (u_line.ppm <= -200.0) cover_wrap_m200++;
      end
      if (u_dut.err_bus.valid) begin
        decision = from_sym(u_dut.err_bus.decision);
        cover_decision_pair[decision_before+1][decision+1]++;
        decision_before = decision;
        if (2 * int'(u_dut.err_bus.error) > scenario_level || -2 * int'(u_dut.err_bus.error) > scenario_level)
          cover_large_error++;
      end
    end
    code_before = pi_code;

    // Echo training that reaches its last gear with the far end silent since the state was entered
    if (rst_n && u_dut.cfg_bus.status.state inside {SEQ_ECHO_TRAIN, SEQ_HOLDOVER}) begin
      if (!echo_visit) echo_visit_far = 1'b0;
      echo_visit = 1'b1;
      if (far_enable) echo_visit_far = 1'b1;
      if (u_dut.u_sequencer.gears[LOOP_EC] == GEAR_IDX_W'(GEAR_COUNT - 1) &&
          u_dut.ec_loop.mode == MODE_TRAIN && !echo_visit_trained) begin
        echo_visit_trained = 1'b1;
        if (!echo_visit_far) cover_far_silent_echo++;
      end
    end else begin
      echo_visit = 1'b0;
      echo_visit_trained = 1'b0;
    end
    rx_valid_twice_before = rx_valid_before;
    rx_valid_before = rx_valid;
  end

  task automatic note_cover();
    int pairs = 0;
    foreach (cover_decision_pair[i, j]) if (cover_decision_pair[i][j] > 0) pairs++;
    u_recorder.note("cover_wrap_up", $sformatf("%0d", cover_wrap_up));
    u_recorder.note("cover_wrap_down", $sformatf("%0d", cover_wrap_down));
    u_recorder.note("cover_adc_clip", $sformatf("%0d", u_line.clip_count));
    u_recorder.note("cover_rx_gap", $sformatf("%0d", cover_rx_gap));
    u_recorder.note("cover_decision_pair", $sformatf("%0d", pairs));
    u_recorder.note("cover_large_error", $sformatf("%0d", cover_large_error));
    u_recorder.note("cover_long_run", $sformatf("%0d", u_line.long_runs));
    u_recorder.note("cover_apb_first_cycle", $sformatf("%0d", cover_apb_first_cycle));
    u_recorder.note("cover_apb_error", $sformatf("%0d", apb.error_count));
    u_recorder.note("cover_wrap_p200", $sformatf("%0d", cover_wrap_p200));
    u_recorder.note("cover_wrap_m200", $sformatf("%0d", cover_wrap_m200));
    u_recorder.note("cover_far_silent_echo", $sformatf("%0d", cover_far_silent_echo));
  endtask

  // Common steps
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles = 8);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    apb.write(addr, data, expect_error);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    apb.read(addr, data, expect_error);
  endtask

  task automatic apb_read_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                                 input logic [31:0] mask = '1, input bit expect_error = 1'b0);
    apb.read_expect(addr, expected, mask, expect_error);
  endtask

  // EC_TAIL from the profile's coupling corner, as software writes it after reset. The pole can
  // be programmed off the line's real corner (+tail_corner_div=1.2 programs corner / 1.2).
  // +ec_tail_reset leaves the register at its reset value, the tail section off, for comparison
  // runs by hand. No make target uses it.
  real tail_corner_div = 1.0;

  task automatic program_ec_tail();
    logic [31:0] word;
    if (u_line.hp_corner_hz <= 0.0) fail("EC_TAIL needs a profile with hp_corner_hz");
    if ($test$plusargs("ec_tail_reset")) begin
      $display("EC_TAIL left at its reset value, tail section off (+ec_tail_reset)");
      u_recorder.note("ec_tail_word", "0x00000");
      return;
    end
    void'($value$plusargs("tail_corner_div=%f", tail_corner_div));
    word = ec_tail_word(u_line.hp_corner_hz / tail_corner_div);
    apb_write(REG_EC_TAIL, word);
    apb_read_expect(REG_EC_TAIL, word);
    u_recorder.note("ec_tail_word", $sformatf("0x%05h", word));
    u_recorder.note("ec_tail_corner_hz", $sformatf("%.0f", u_line.hp_corner_hz / tail_corner_div));
  endtask

  `include "dfy_test_fixed.sv"
  `include "dfy_test_rand_reset.sv"
  `include "dfy_test_reset.sv"
  `include "dfy_test_ppm.sv"
  `include "dfy_test_echo.sv"
  `include "dfy_test_snapshot.sv"
  `include "dfy_test_slip.sv"
  `include "dfy_test_corner.sv"
  `include "dfy_test_startup.sv"
  `include "dfy_test_steady.sv"
  `include "dfy_test_drift.sv"
  `include "dfy_test_force.sv"
  `include "dfy_test_agc.sv"
  `include "dfy_test_cover.sv"
  `include "dfy_test_leak.sv"
  `include "dfy_test_slip2.sv"
  `include "dfy_test_fd_sat.sv"
  `include "dfy_test_main_pos.sv"
  `include "dfy_test_relink.sv"
  `include "dfy_test_start.sv"
  `include "dfy_test_quiet.sv"
`ifdef DFY_HAVE_TEST_REGS
  `include "dfy_test_regs.sv"
`endif

  task automatic run_regs();
    apply_reset();
`ifdef DFY_HAVE_TEST_REGS
    test_regs();
`else
    fail("dfy_test_regs.sv is missing");
`endif
  endtask

  // Test selection
  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("profile=%s", profile_path));
    void'($value$plusargs("scenario=%s", scenario_path));
    void'($value$plusargs("out=%s", out_folder));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("settle=%d", settle_cycles));
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4 * symbols + 200000;
    if (out_folder.len() > 0 && out_folder[out_folder.len()-1] != "/")
      out_folder = {out_folder, "/"};
    test_name = test;
    void'($value$plusargs("name=%s", test_name));
    u_line.set_seed(seed);
    u_phy.set_seed(seed);
    u_recorder.folder = out_folder;

    case (test)
      "fixed": test_fixed();
      "rand_reset": test_rand_reset();
      "soft_reset": test_soft_reset();
      "pi_force": test_pi_force();
      "ppm": test_ppm();
      "echo_train": test_echo_train();
      "regs": run_regs();
      "snapshot": test_snapshot();
      "slip_fwd", "slip_bwd", "slip_revolutions", "code_sweep": test_slip(test);
      "echo_taps", "wander_runs", "agc_clip": test_corner(test);
      "cold_start_slave", "cold_start_master", "loss_burst", "loss_open", "loss_echo_step", "loss_none":
      test_startup(test);
      "steady": test_steady();
      "holdover_master", "role_change", "far_silent", "far_in_echo", "far_retrain_gap",
          "far_silent_window2":
      test_startup(test);
      "master_drift", "master_slips", "master_hold", "master_lock": test_drift(test);
      "disturb_sweep": test_disturb_sweep();
      "force": test_force();
      "apb_chain": test_apb_chain();
      "agc_loop": test_agc_loop();
      "cover_sequencer": test_cover_sequencer();
      "cover_slips": test_cover_slips();
      "cover_windows": test_cover_windows();
      "cover_retrain_loss": test_cover_retrain_loss();
      "leak": test_leak();
      "slip2_pairs", "slip2_bound", "slip2_event", "slip2_leak": test_slip2(test);
      "fd_sat": test_fd_sat();
      "main_pos": test_main_pos();
      "relink_acq", "relink_qualify": test_relink(test.substr(7, test.len() - 1));
      "start_cold_soft_reset", "start_cold_role": test_start_cold(test == "start_cold_role");
      "far_start_idle", "far_start_soft": test_far_start(test == "far_start_soft");
      "quiet_window1", "quiet_holdover", "quiet_runs", "quiet_entry", "quiet_swing": test_quiet(test);
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (apb.wait_count != 0)
      fail($sformatf("%0d APB wait states, the bank has none", apb.wait_count));
    note_cover();
    u_recorder.write_summary();
    pass();
    $finish;
  end

endmodule

// RTL trace of the reduced top for the gate-level datapath test
`timescale 1ps / 1fs

module dfy_gls_trace_tb
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
;

  localparam int unsigned EcTapCount = 16;
  localparam int unsigned FfeTapCount = 8;
  localparam real PeriodPs = 15000.0;
  localparam int TicksPerUi = 128;

  string profile_path = "";
  string scenario_path = "";
  string trace_path = "";
  longint symbols = 2000;
  longint adapt_symbols = 1000;
  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic role_master = 1'b1;
  longint edge_tick = 0;
  logic [PI_W-1:0] clock_code = '0;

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

  // Clock and edge time in ticks
  // As in the top-level testbench, a code step of the slave moves its next edge by one tick.
  // Real time does not matter here, so every period is nominal.
  initial begin
    int code_step;
    forever begin
      clk = 1'b1;
      #(PeriodPs / 2.0);
      clk = 1'b0;
      code_step = int'(PI_W'(pi_code - clock_code));
      if (code_step >= TicksPerUi / 2) code_step -= TicksPerUi;
      clock_code = pi_code;
      if (role_master) code_step = 0;
      #(PeriodPs / 2.0);
      edge_tick += TicksPerUi + code_step;
    end
  end

  dfy_top #(
      .EC_TAP_COUNT (EcTapCount),
      .FFE_TAP_COUNT(FfeTapCount)
  ) u_dut (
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

  // Trace, one line per cycle
  // Every signal settles between rising edges, so the line is written at the falling edge: the
  // inputs that the next rising edge samples and the outputs of this cycle.
  int trace_fd = 0;
  longint trace_lines = 0;
  longint valid_count = 0;
  longint positive_count = 0;
  longint negative_count = 0;
  longint code_changes = 0;
  logic [PI_W-1:0] code_before = '0;

  always @(negedge clk) begin
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "%b %b %h %h %h %b %b %b %h %h %h %b %b %h %b %b %b", rst_n, role_master,
                adc_data, tx_symbol, paddr, psel, penable, pwrite, pwdata, pi_code, rx_symbol,
                rx_valid, link_ok, prdata, pready, pslverr, irq);
      trace_lines++;
      if (rst_n && rx_valid) begin
        valid_count++;
        if (rx_symbol == SYM_POS) positive_count++;
        if (rx_symbol == SYM_NEG) negative_count++;
      end
      if (rst_n && pi_code != code_before) code_changes++;
      code_before = pi_code;
    end
  end

  `include "dfy_scenario.svh"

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

  task automatic wait_code(input int code);
    int cycles = 0;
    while (pi_code != PI_W'(code)) begin
      @(posedge clk);
      cycles++;
      if (cycles > 2 * PI_STEPS) fail($sformatf("pi_code stuck at %0d, forced %0d", pi_code, code));
    end
  endtask

  // Operating point and the scenario's coefficients, cut to the reduced tap counts
  // This is configure_manual at 16 echo and 8 FFE taps. The words beyond the tap counts are
  // unmapped on this top, and one such write must be refused, or the trace is of the wrong build.
  task automatic configure_reduced();
    loop_mode_e modes[NUM_LOOPS];
    logic [31:0] word;

    foreach (modes[k]) modes[k] = MODE_HOLD;
    if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;

    apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
    apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));
    apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
    apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
    apb_write(REG_FORCE_AGC, force_agc_word(1'b1, scenario_agc_gain));
    apb_write(REG_FORCE_PI, force_pi_word(1'b1, scenario_pi_code));

    apb_read(REG_EC_CFG, word);
    apb_write(REG_EC_CFG, bulk_delay_field(word, scenario_bulk));
    apb_write(REG_FFE_CFG, ffe_cfg_word(scenario_main_pos, scenario_main_value));
    apb_read(REG_DFE_CFG, word);
    apb_write(REG_DFE_CFG, slicer_level_field(word, scenario_level));

    for (int k = 0; k < EcTapCount; k++) apb_write(REG_EC_COEF_BASE + 12'(4 * k), scenario_ec[k]);
    for (int k = 0; k < FfeTapCount; k++)
      apb_write(REG_FFE_COEF_BASE + 12'(4 * k), scenario_ffe[k]);
    for (int k = 0; k < DFE_TAPS; k++) apb_write(REG_DFE_COEF_BASE + 12'(4 * k), scenario_dfe[k]);
    apb_write(REG_EC_COEF_BASE + 12'(4 * EcTapCount), '0, 1'b1);
  endtask

  // Timing loop released on gear 0, so that pi_code follows the detector during the run
  task automatic release_timing();
    loop_mode_e modes[NUM_LOOPS];
    foreach (modes[k]) modes[k] = MODE_HOLD;
    if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
    modes[LOOP_TR] = MODE_TRACK;
    apb_write(REG_FORCE_PI, force_pi_word(1'b0, scenario_pi_code));
    apb_write(REG_MANUAL_MODE, manual_word(modes, 0));
  endtask

  // Then every loop adapts from the fixed coefficients, the AGC still forced
  task automatic release_loops();
    loop_mode_e modes[NUM_LOOPS];
    foreach (modes[k]) modes[k] = MODE_TRACK;
    apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));
  endtask

  // Live state over APB while the symbols run, so prdata carries datapath results too
  task automatic run_symbols(input longint count);
    logic [APB_ADDR_W-1:0] live[4] = '{REG_MSE, REG_LEVEL, REG_OFFSET, REG_PI_CODE};
    logic [31:0] word;
    longint stop = trace_lines + count;
    int index = 0;
    while (trace_lines < stop) begin
      apb_read(live[index%4], word);
      index++;
      wait_cycles(60);
    end
  endtask

  // Adapted coefficients onto prdata through a snapshot
  task automatic read_coefficients();
    logic [31:0] word;
    apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
    for (int k = 0; k < EcTapCount; k++) apb_read(REG_EC_COEF_BASE + 12'(4 * k), word);
    for (int k = 0; k < FfeTapCount; k++) apb_read(REG_FFE_COEF_BASE + 12'(4 * k), word);
    for (int k = 0; k < DFE_TAPS; k++) apb_read(REG_DFE_COEF_BASE + 12'(4 * k), word);
  endtask

  initial begin
    void'($value$plusargs("profile=%s", profile_path));
    void'($value$plusargs("scenario=%s", scenario_path));
    void'($value$plusargs("trace=%s", trace_path));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("adapt_symbols=%d", adapt_symbols));
    void'($value$plusargs("seed=%d", seed));
    test_name = "gls_trace";
    if (trace_path.len() == 0) fail("no +trace= file");
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) fail($sformatf("cannot write %s", trace_path));
    $fdisplay(trace_fd, "# generated by dv/gls/dfy_gls_trace_tb.sv");
    $fdisplay(trace_fd, "# rst_n role_master adc_data tx_symbol paddr psel penable pwrite pwdata",
              " | pi_code rx_symbol rx_valid link_ok prdata pready pslverr irq");
    u_line.set_seed(seed);
    u_phy.set_seed(seed);

    scenario_line("gls_trace");
    apply_reset();
    configure_reduced();
    wait_code(scenario_pi_code);
    release_timing();
    run_symbols(symbols);
    release_loops();
    run_symbols(adapt_symbols);
    read_coefficients();
    @(negedge clk);
    $fclose(trace_fd);
    trace_fd = 0;

    // A trace with an idle receiver would compare nothing
    $display("gls_trace: %0d lines, %0d valid decisions (%0d +1, %0d -1), %0d pi_code changes",
             trace_lines, valid_count, positive_count, negative_count, code_changes);
    if (valid_count < symbols * 9 / 10)
      fail($sformatf("only %0d valid decisions in %0d symbols", valid_count, symbols));
    if (positive_count == 0 || negative_count == 0) fail("decisions are not ternary");
    pass();
    $finish;
  end

endmodule

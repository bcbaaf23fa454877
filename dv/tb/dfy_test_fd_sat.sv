// Timing loop in full-duplex tracking on a gear whose unused integral step clamps

localparam int FdSatProportionalShift = 12;

task automatic test_fd_sat();
  logic [31:0] count;
  int integral_shift;
  longint start;
  longint reads = 0;

  scenario_line("fd_sat");
  integral_shift = 2 + int'(seed % 7);
  void'($value$plusargs("integral_shift=%d", integral_shift));

  apply_reset();
  configure_manual(scenario_ofs_mode != 0, MODE_TRACK_FD);
  wait_code(scenario_pi_code);
  apb_write(REG_GEAR_BASE + 12'(GEAR_SCHED_STRIDE * SCHED_TR + 4 * scenario_gear),
            32'((FdSatProportionalShift << GEAR_SHIFT_LSB) | (integral_shift << GEAR_SHIFT2_LSB)));
  wait_cycles(4 * EC_TAPS);

  // The clear drops what the automatic training after reset counted, and the loop owns the code
  // from the end of the force
  apb_write(REG_CNT_CLEAR, 32'(1 << CNT_SAT_TR));
  apb_write(REG_FORCE_PI, force_pi_word(1'b0, scenario_pi_code));
  start = edge_count;

  // The reads leave one idle cycle between them, because back_to_back() in a loop loses the new
  // psel in this Verilator build. The counter keeps every event, so no count is missed.
  while (edge_count - start < symbols) begin
    apb_read(REG_CNT_BASE + 12'(4 * CNT_SAT_TR), count);
    reads++;
    if (count[CNT_W-1:0] != 0)
      fail($sformatf(
           "CNT_SAT_TR reads %0d, %0d cycles into TRACK_FD at SHIFT %0d, SHIFT2 %0d",
           count[CNT_W-1:0],
           edge_count - start,
           FdSatProportionalShift,
           integral_shift
           ));
  end

  u_recorder.note("integral_shift", $sformatf("%0d", integral_shift));
  u_recorder.note("reads", $sformatf("%0d", reads));
  $display("%s: %s, SHIFT2 %0d, CNT_SAT_TR read %0d times over %0d cycles, always 0, pi_code %0d",
           test_name, scenario_master ? string'("master") : string'("slave"), integral_shift,
           reads, edge_count - start, pi_code);
endtask

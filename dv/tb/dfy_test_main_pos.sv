// FFE main tap moved while the block is disabled, with the FFE taps moved along

localparam int MainPosSettle = 200;

int main_pos_offsets[3] = '{-1, 1, 0};
int main_pos_now = FFE_MAIN_POS_DEF;
int main_pos_lag = 0;

// Disable, move MAIN_POS and every other FFE tap by the same offset, enable again in manual mode.
// The moved equalizer gives the same decisions, one symbol later per step of p, apart from the tap
// that falls off the end.
task automatic main_pos_move(input int position);
  int offset = position - scenario_main_pos;
  int source;

  apb_write(REG_CTRL, 32'(1 << CTRL_MANUAL));
  apb_write(REG_FFE_CFG, ffe_cfg_word(position, scenario_main_value));
  for (int k = 0; k < FFE_TAPS; k++) begin
    if (k == position) continue;
    source = k - offset;
    apb_write(REG_FFE_COEF_BASE + 12'(4 * k),
              (source >= 0 && source < FFE_TAPS) ? scenario_ffe[source] : '0);
  end
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
endtask

// Receive stream after the move: no error, and one symbol of latency per step of p
task automatic main_pos_check(input int position, input bit first);
  wait_cycles(MainPosSettle);
  u_monitor.start();
  wait_cycles(symbols);
  u_monitor.stop();
  $display("%s: MAIN_POS %0d, %0d symbols, %0d errors, lag %0d", test_name, position,
           u_monitor.checked, u_monitor.errors, u_monitor.lag);

  if (!u_monitor.aligned)
    fail($sformatf("MAIN_POS %0d: receive stream never aligned with the far-end symbols", position
         ));
  if (u_monitor.checked < symbols * 9 / 10)
    fail($sformatf(
         "MAIN_POS %0d: only %0d of %0d symbols received", position, u_monitor.checked, symbols));
  if (u_monitor.errors != 0)
    fail($sformatf(
         "MAIN_POS %0d: %0d symbol errors in %0d symbols",
         position,
         u_monitor.errors,
         u_monitor.checked
         ));
  if (!first && u_monitor.lag != main_pos_lag - (position - main_pos_now))
    fail($sformatf(
         "MAIN_POS %0d after %0d: lag %0d, expected %0d",
         position,
         main_pos_now,
         u_monitor.lag,
         main_pos_lag - (position - main_pos_now)
         ));
  main_pos_now = position;
  main_pos_lag = u_monitor.lag;
endtask

task automatic test_main_pos();
  scenario_line("main_pos");
  apply_reset();
  configure_manual(scenario_ofs_mode != 0);
  wait_code(scenario_pi_code);
  wait_cycles(4 * EC_TAPS);
  main_pos_check(scenario_main_pos, 1'b1);

  foreach (main_pos_offsets[i]) begin
    main_pos_move(scenario_main_pos + main_pos_offsets[i]);
    main_pos_check(scenario_main_pos + main_pos_offsets[i], 1'b0);
  end
  u_recorder.note("main_pos_lag", $sformatf("%0d", main_pos_lag));
endtask

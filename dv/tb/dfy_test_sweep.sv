// Every code in both directions, the line model keeping the ADC contract at each one
localparam int SweepDwell = 400;
localparam int SweepMinSamples = 200;

task automatic test_code_sweep();
  int missing = 0;

  slip_setup(SlipWalkCodes / 2);
  slip_walk(1, PI_STEPS, SweepDwell);
  slip_walk(-1, PI_STEPS, SweepDwell);
  wait_cycles(2000);
  slip_finish(0);

  for (int c = 0; c < PI_STEPS; c++) if (slip_code_count[c] < SweepMinSamples) missing++;

  if (missing != 0)
    fail($sformatf("%0d codes with fewer than %0d measured symbols", missing, SweepMinSamples));
  if (slip_fwd_count != 1 || slip_bwd_count != 1) fail("expected one slip in each direction");
  if (slip_bubbles != 1) fail($sformatf("%0d bubbles at rx_valid, expected 1", slip_bubbles));
endtask

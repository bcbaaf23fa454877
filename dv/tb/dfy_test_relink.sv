// Retrains after failed trainings and the relink of a restarted schedule, seen at the ports
localparam longint RelinkBudget = 150000;
localparam int RelinkShortAcq = 52;
localparam int RelinkShortQualify = 1;
localparam int RelinkAcqFailures = 3;
localparam longint RelinkAcqLimit = 8000;
localparam longint RelinkQualifyLimit = 60000;
localparam real RelinkQualifyPpm = 100.0;
localparam int RelinkShownMisses = 3;

// Training starts after a failure. TRAIN_FAIL is the only enabled interrupt, and the poll clears it at
// once, so every failure raises irq in the cycle after its first WAIT cycle.
bit relink_on = 1'b0;
logic relink_irq_before = 1'b0;
longint relink_starts[$];

always @(posedge clk) begin
  if (relink_on && rst_n && irq && !relink_irq_before) relink_starts.push_back(edge_count - 2);
  relink_irq_before = irq;
end

// Reads in access-phase cycles
longint relink_status_cycle[$];
int relink_status_state[$];
longint relink_freq_cycle[$];
longint relink_freq_value[$];
string relink_misses[$];

task automatic relink_miss(input string reason);
  relink_misses.push_back(reason);
  $display("relink: MISS %s", reason);
endtask

// Cycles from the MSE preset until the average falls below the threshold with a perfect error
function automatic longint relink_decay(input int shift, input longint threshold);
  longint accumulator = ((longint'(1) << MSE_W) - 1) << shift;
  longint count = 0;
  while ((accumulator >> shift) >= threshold) begin
    accumulator -= accumulator >> shift;
    count++;
  end
  return count;
endfunction

// Both checks run on the whole record once the run ends. A state read belongs to the last start
// before it, and so does a FREQ read taken after that start's first WAIT cycle.
task automatic relink_judge(input longint first_start, input longint decay, output int freq_checks);
  int status_index = 0;
  int freq_index = 0;
  int start_index = 0;
  int early = 0;
  int nonzero = 0;
  longint start = first_start;
  longint early_start = -1;
  bit after_failure = 1'b0;
  bit waiting = 1'b0;
  int pending[$];
  longint cycle;
  bit take_status;

  freq_checks = 0;
  while (status_index < relink_status_cycle.size() || freq_index < relink_freq_cycle.size()) begin
    take_status = freq_index >= relink_freq_cycle.size() ||
        (status_index < relink_status_cycle.size() &&
         relink_status_cycle[status_index] < relink_freq_cycle[freq_index]);
    cycle = take_status ? relink_status_cycle[status_index] : relink_freq_cycle[freq_index];

    while (start_index < relink_starts.size() && relink_starts[start_index] < cycle) begin
      start = relink_starts[start_index];
      start_index++;
      after_failure = 1'b1;
      waiting = 1'b1;
      pending.delete();
    end

    if (take_status) begin
      if (relink_status_state[status_index] == int'(SEQ_ACQ_DD) && cycle - start < decay &&
          start != early_start) begin
        early_start = start;
        early++;
        if (early <= RelinkShownMisses)
          relink_miss($sformatf("SEQ_ACQ_DD %0d cycles after the training start at %0d, the preset needs %0d",
                                cycle - start, start, decay));
      end

      // FREQ reads between two WAIT reads fell in WAIT
      if (relink_status_state[status_index] != int'(SEQ_WAIT)) waiting = 1'b0;
      if (waiting) begin
        foreach (pending[i]) begin
          freq_checks++;
          if (relink_freq_value[pending[i]] != 0) begin
            nonzero++;
            if (nonzero <= RelinkShownMisses)
              relink_miss($sformatf("FREQ %0d in cycle %0d, in SEQ_WAIT after the failure at %0d",
                                    relink_freq_value[pending[i]], relink_freq_cycle[pending[i]], start));
          end
        end
      end
      pending.delete();
      status_index++;
    end else begin
      if (after_failure && cycle <= start + 2) begin
        freq_checks++;
        if (relink_freq_value[freq_index] != 0) begin
          nonzero++;
          if (nonzero <= RelinkShownMisses)
            relink_miss($sformatf("FREQ %0d in cycle %0d, %0d cycles after the failure at %0d",
                                  relink_freq_value[freq_index], cycle, cycle - start, start));
        end
      end else if (after_failure && waiting) begin
        pending.push_back(freq_index);
      end
      freq_index++;
    end
  end

  $display("relink: %0d training starts after a failure, %0d state reads, %0d FREQ reads checked",
           relink_starts.size(), relink_status_cycle.size(), freq_checks);
  if (early > RelinkShownMisses) relink_miss($sformatf("%0d training starts with an early SEQ_ACQ_DD", early));
  if (nonzero > RelinkShownMisses) relink_miss($sformatf("%0d nonzero FREQ reads in all", nonzero));
endtask

// Slave with a short acquisition timeout in window 1 (kind "acq"), or a short qualification timeout
// in window 4 (kind "qualify"). The timeout goes back to its reset value and the PHY control restarts
// its schedule, which must bring the link back within the cold-start budget without a reset.
task automatic test_relink(input string kind);
  logic [31:0] word;
  logic [31:0] fails;
  longint first_start;
  longint decay;
  longint gap;
  longint restart = -1;
  longint silence_start = -1;
  longint failure_cycle = -1;
  longint link_time = -1;
  int phase = 0;
  int freq_checks;
  bit qualify = (kind == "qualify");
  longint phase_limit = qualify ? RelinkQualifyLimit : RelinkAcqLimit;

  if (profile_path.len() == 0) fail($sformatf("%s needs +profile=", test));
  gap = 500 + longint'(scramble(64'(seed)) % 2501);
  void'($value$plusargs("gap=%d", gap));
  role_master = 1'b0;
  u_line.load_profile(profile_path);
  u_line.fe_offset_ui = 0.37;
  u_line.ppm = qualify ? RelinkQualifyPpm : 0.0;
  u_phy.restart_gap = gap;

  // Only window 4 of the first schedule matters to the qualify case, so its windows are short
  if (qualify) u_phy.set_windows(16000, 16000, 4000, 2000);
  else u_phy.set_windows(30000, 40000, 30000, 30000);
  $display("%s: %s slave at %.0f ppm, restart gap %0d", test_name, u_line.profile_name, u_line.ppm, gap);

  apply_reset();
  first_start = edge_count;
  relink_on = 1'b1;
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TRAIN_FAIL));
  if (qualify) apb_write(REG_SEQ_TIMEOUT_QUALIFY, 32'(RelinkShortQualify));
  else apb_write(REG_SEQ_TIMEOUT_ACQ, 32'(RelinkShortAcq));
  apb_read(REG_MSE_CFG, word);
  decay = relink_decay(int'(word[3:0]), longint'(DD_THRESH_DEF));
  startup_program_tail();
  u_phy.start_training();

  while (phase < 3) begin
    if (irq) apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_TRAIN_FAIL));

    // A STATUS read chained at the rising edge got no pready here, so each setup phase starts at the
    // falling edge after the last access phase. That still gives one read every two cycles.
    @(negedge clk);
    apb.back_to_back();
    apb_read(REG_STATUS, word);
    relink_status_cycle.push_back(edge_count - 1);
    relink_status_state.push_back(int'(word[STATUS_STATE_LSB+:STATUS_STATE_W]));
    @(negedge clk);
    apb.back_to_back();
    apb_read(REG_FREQ, word);
    relink_freq_cycle.push_back(edge_count - 1);
    relink_freq_value.push_back(longint'($signed(word)));

    case (phase)
      // Short timeout until it has failed
      0: begin
        if (!qualify && relink_starts.size() >= RelinkAcqFailures) begin
          apb_write(REG_SEQ_TIMEOUT_ACQ, 32'(TIMEOUT_ACQ_DEF));
          u_phy.free_run(1'b0, 1'b0);
          silence_start = edge_count;
          failure_cycle = relink_starts[$];
          phase = 1;
        end else if (qualify && relink_starts.size() > 0) begin
          // Full windows from the restart on, and the short window 4 until then
          apb_write(REG_SEQ_TIMEOUT_QUALIFY, 32'(TIMEOUT_QUALIFY_DEF));
          u_phy.set_windows(30000, 40000, 30000, 2000);
          failure_cycle = relink_starts[$];
          phase = 1;
        end else if (link_ok || edge_count - first_start > phase_limit) begin
          phase = 3;
        end
      end

      // Silent gap, then window 1 of the restarted schedule
      1: begin
        if (!qualify && edge_count - silence_start >= gap) begin
          u_phy.start_training();
          restart = edge_count;
          phase = 2;
        end else if (qualify && int'(u_phy.state) == 1) begin
          restart = u_phy.window1_start + edge_count - u_phy.cycle;
          u_phy.set_windows(30000, 40000, 30000, 30000);
          phase = 2;
        end
      end

      default: begin
        if (link_ok) begin
          link_time = edge_count - restart;
          phase = 3;
        end else if (edge_count - restart > RelinkBudget) begin
          phase = 3;
        end
      end
    endcase
  end
  relink_on = 1'b0;

  apb_read(REG_TRAIN_FAIL, fails);
  if (failure_cycle < 0)
    relink_miss($sformatf("no training failed with the short %s timeout (TRAIN_FAIL 0x%02h)",
                          qualify ? "qualification" : "acquisition", fails[FAIL_W-1:0]));
  else if (!fails[qualify ? FAIL_QUALIFY_TIMEOUT : FAIL_ACQ_TIMEOUT])
    relink_miss($sformatf("TRAIN_FAIL 0x%02h, the short timeout never ran out", fails[FAIL_W-1:0]));
  if (failure_cycle >= 0 && link_time < 0)
    relink_miss($sformatf("no link_ok within %0d symbols of the schedule restart at %0d", RelinkBudget,
                          restart));

  relink_judge(first_start, decay, freq_checks);
  if (qualify && freq_checks == 0) relink_miss("no FREQ read fell in SEQ_WAIT after the failure");

  $display("figure link_time_symbols %0d (target <= %0d), failures %0d, first restart at %0d",
           link_time, RelinkBudget, relink_starts.size(), restart);
  u_recorder.note("link_time_symbols", $sformatf("%0d", link_time));
  u_recorder.note("failures", $sformatf("%0d", relink_starts.size()));
  u_recorder.note("freq_checks", $sformatf("%0d", freq_checks));
  if (relink_misses.size() != 0) fail(join_checks(relink_misses));
endtask

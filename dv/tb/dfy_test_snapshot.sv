// Coefficient snapshots while the echo canceller, FFE and DFE adapt on a live channel

localparam int SnapRing = 8192;
localparam int SnapWords = EC_TAPS + FFE_TAPS + DFE_TAPS;
localparam int SnapGear = 1;
localparam int SnapEchoShift = 12;
localparam int SnapFfeShift = 11;
localparam int SnapDfeShift = 11;

// Port history by cycle, and the access phases of the requests under test
longint snap_cycle = 0;
int snap_tx[SnapRing];
int snap_error[SnapRing];
bit snap_error_valid[SnapRing];
longint snap_access = -1;
longint freeze_access = -1;
longint force_access = -1;

// Values seen at an edge belong to the cycle that ends there
always @(posedge clk) begin
  int slot;
  slot = int'(snap_cycle % SnapRing);
  snap_tx[slot] = from_sym(tx_symbol);
  snap_error[slot] = int'($signed(u_dut.err_bus.error));
  snap_error_valid[slot] = u_dut.err_bus.valid;
  if (psel && penable && pready && pwrite) begin
    if (paddr == REG_CMD && pwdata[CMD_SNAPSHOT]) snap_access = snap_cycle;
    if (paddr == REG_FREEZE) freeze_access = snap_cycle;
    if (paddr >= REG_EC_COEF_BASE && paddr < REG_EC_COEF_BASE + APB_ADDR_W'(4 * EC_TAPS))
      force_access = snap_cycle;
  end
  snap_cycle++;
end

// Step of the echo taps, rounded to nearest with ties away from zero
function automatic longint snap_step(input int error);
  longint magnitude = (error < 0) ? -longint'(error) * 1024 : longint'(error) * 1024;
  magnitude = (magnitude + (longint'(1) << (SnapEchoShift - 1))) >>> SnapEchoShift;
  return (error < 0) ? -magnitude : magnitude;
endfunction

// Echo update of tap k in cycle c (applied at the edge that ends it), from the ports alone.
// The step of cycle c comes from the error bus in cycle c-1, the regressor is the transmit
// symbol of the sample that error belongs to.
function automatic longint snap_echo_update(input int k, input longint c);
  int error_slot = int'((c - 1) % SnapRing);
  int tx_slot = int'((c - 12 - scenario_main_pos - scenario_bulk - k) % SnapRing);
  if (!snap_error_valid[error_slot]) return 0;
  return longint'(snap_tx[tx_slot]) * snap_step(snap_error[error_slot]);
endfunction

function automatic longint snap_echo_moves(input int k, input longint first, input longint last);
  longint sum = 0;
  for (longint c = first; c <= last; c++) sum += snap_echo_update(k, c);
  return sum;
endfunction

// The local transmitter must stay active through the window, or the echo loop stops
function automatic bit snap_tx_active(input longint first, input longint last);
  int silent = 0;
  for (longint c = first - TX_ACTIVE_WINDOW; c <= last; c++) begin
    silent = (snap_tx[int'(c%SnapRing)] == 0) ? silent + 1 : 0;
    if (silent >= TX_ACTIVE_WINDOW) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic logic [APB_ADDR_W-1:0] snap_gear_addr(input sched_e schedule);
  return REG_GEAR_BASE + APB_ADDR_W'(GEAR_SCHED_STRIDE * schedule + 4 * SnapGear);
endfunction

function automatic logic [APB_ADDR_W-1:0] snap_word_addr(input int index);
  if (index < EC_TAPS) return REG_EC_COEF_BASE + APB_ADDR_W'(4 * index);
  if (index < EC_TAPS + FFE_TAPS) return REG_FFE_COEF_BASE + APB_ADDR_W'(4 * (index - EC_TAPS));
  return REG_DFE_COEF_BASE + APB_ADDR_W'(4 * (index - EC_TAPS - FFE_TAPS));
endfunction

task automatic snap_read_all(output logic [31:0] words[SnapWords]);
  for (int i = 0; i < SnapWords; i++) apb_read(snap_word_addr(i), words[i]);
endtask

task automatic snap_expect_sequence(input int count);
  apb_read_expect(REG_SNAP_STATUS, 32'h0001_0000 | 32'(count & 16'hFFFF));
endtask

task automatic snap_adapt(input bit adapt);
  loop_mode_e modes[NUM_LOOPS];
  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (scenario_ofs_mode != 0) modes[LOOP_OFS] = MODE_TRACK;
  if (adapt) begin
    modes[LOOP_EC]  = MODE_TRACK;
    modes[LOOP_FFE] = MODE_TRACK;
    modes[LOOP_DFE] = MODE_TRACK;
  end
  apb_write(REG_MANUAL_MODE, manual_word(modes, SnapGear));
endtask

task automatic test_snapshot();
  logic [31:0] frozen_first[SnapWords];
  logic [31:0] frozen_second[SnapWords];
  logic [31:0] moving[SnapWords];
  logic [31:0] settled[SnapWords];
  int force_taps[5] = '{0, 7, 23, 52, 79};
  int sequence_count = 0;
  int moved = 0;
  int collided = 0;
  int tap;
  longint expected;
  longint first;
  longint last;
  longint forced;

  setup_fixed_link();
  apb_write(snap_gear_addr(SCHED_EC_TRACK), 32'(SnapEchoShift));
  apb_write(snap_gear_addr(SCHED_FFE), 32'(SnapFfeShift));
  apb_write(snap_gear_addr(SCHED_DFE), 32'(SnapDfeShift));
  snap_adapt(1'b1);
  expect_clean_run(symbols, "adapting from the ideal coefficients");

  // Freeze, then a snapshot in the next transfer, then a second one much later
  apb_write(REG_FREEZE, 32'h7F);
  apb.back_to_back();
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  sequence_count++;
  snap_read_all(frozen_first);
  wait_cycles(1000);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  sequence_count++;
  snap_expect_sequence(sequence_count);
  snap_read_all(frozen_second);
  foreach (frozen_first[i]) begin
    if (frozen_first[i] !== frozen_second[i])
      fail($sformatf(
           "frozen word 0x%03h read 0x%08h right after the freeze and 0x%08h later",
           snap_word_addr(
               i
           ),
           frozen_first[i],
           frozen_second[i]
           ));
  end
  foreach (scenario_ec[k]) if (frozen_first[k] !== scenario_ec[k]) moved++;
  foreach (scenario_ffe[k]) if (frozen_first[EC_TAPS+k] !== scenario_ffe[k]) moved++;
  foreach (scenario_dfe[k]) if (frozen_first[EC_TAPS+FFE_TAPS+k] !== scenario_dfe[k]) moved++;
  if (moved == 0) fail("no coefficient moved away from the loaded values while adapting");
  $display("snapshot: %0d of %0d words moved while adapting, frozen snapshots equal", moved,
           SnapWords);

  // Snapshot while adapting, then freeze in the next transfer. Every echo tap must equal its
  // frozen value minus the updates of the cycles from the snapshot access phase to the freeze
  // access phase, which the port history gives exactly.
  apb_write(REG_FREEZE, '0);
  wait_cycles(500);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  apb.back_to_back();
  apb_write(REG_FREEZE, 32'h7F);
  wait_cycles(1);
  first = snap_access;
  last  = freeze_access;
  sequence_count++;
  snap_read_all(moving);
  apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
  sequence_count++;
  snap_expect_sequence(sequence_count);
  snap_read_all(settled);
  if (last != first + 2) fail($sformatf("freeze access %0d, snapshot access %0d", last, first));
  if (!snap_tx_active(first, last)) fail("local transmitter silent around the snapshot");
  moved = 0;
  for (int k = 0; k < EC_TAPS; k++) begin
    expected = longint'($signed(moving[k])) + snap_echo_moves(k, first, last);
    if (expected != 0 && expected != longint'($signed(moving[k]))) moved++;
    if (longint'($signed(settled[k])) != expected)
      fail($sformatf(
           "echo tap %0d: snapshot %0d plus the updates of cycles %0d to %0d gives %0d, frozen %0d",
           k,
           $signed(
               moving[k]
           ),
           first,
           last,
           expected,
           $signed(
               settled[k]
           )
           ));
  end
  if (moved == 0) fail("no echo tap moved between the snapshot and the freeze");
  $display("snapshot: taken while adapting, %0d echo taps moved in the three cycles to the freeze",
           moved);

  // Snapshot, force one echo tap, freeze, each in the next transfer. The shadow keeps the value
  // before the force, and the force replaces the update of its own cycle.
  foreach (force_taps[i]) begin
    tap = force_taps[i];
    apb_write(REG_FREEZE, '0);
    wait_cycles(300);
    apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
    apb.back_to_back();
    apb_write(REG_EC_COEF_BASE + APB_ADDR_W'(4 * tap), '0);
    apb.back_to_back();
    apb_write(REG_FREEZE, 32'h7F);
    wait_cycles(1);
    first  = snap_access;
    forced = force_access;
    last   = freeze_access;
    sequence_count++;
    snap_read_all(moving);
    apb_write(REG_CMD, 32'(1 << CMD_SNAPSHOT));
    sequence_count++;
    snap_expect_sequence(sequence_count);
    snap_read_all(settled);
    if (forced != first + 2 || last != forced + 2)
      fail($sformatf("access phases %0d, %0d, %0d are not back to back", first, forced, last));
    if (!snap_tx_active(first, last)) fail("local transmitter silent around the force");
    if (snap_echo_update(tap, forced) != 0) collided++;
    for (int k = 0; k < EC_TAPS; k++) begin
      if (k == tap) expected = snap_echo_moves(k, forced + 1, last);
      else expected = longint'($signed(moving[k])) + snap_echo_moves(k, first, last);
      if (longint'($signed(settled[k])) != expected)
        fail($sformatf(
             "echo tap %0d (forced tap %0d): expected %0d after the freeze, read %0d",
             k,
             tap,
             expected,
             $signed(
                 settled[k]
             )
             ));
    end
    if (moving[tap] === '0) fail($sformatf("echo tap %0d was 0 before the force", tap));

    // Put the tap back so that the link stays clean
    apb_write(REG_EC_COEF_BASE + APB_ADDR_W'(4 * tap), moving[tap]);
  end
  if (collided == 0) fail("no force met an update of its own tap");
  $display("snapshot: %0d of %0d forces met an update of the same tap in the same cycle", collided,
           $size(force_taps));

  // Adaptation again, with a clean link after all the forces
  apb_write(REG_FREEZE, '0);
  expect_clean_run(symbols, "after the forces");
  u_recorder.note("snapshots", $sformatf("%0d", sequence_count));
endtask

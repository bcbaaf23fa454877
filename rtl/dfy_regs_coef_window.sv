// Coefficient window, loop-state forces and the command register. Everything
// here reaches a DSP unit, so it is decoded from paddr in the setup phase and
// the force, snapshot and retrain pulses come from flops in the access phase.
// During soft reset such an access completes with an error and sends nothing.
module dfy_regs_coef_window
  import dfy_pkg::*;
#(
    parameter int unsigned EC_TAP_COUNT  = EC_TAPS,
    parameter int unsigned FFE_TAP_COUNT = FFE_TAPS,
    parameter int unsigned DFE_TAP_COUNT = DFE_TAPS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  soft_reset,
    input  logic                  capture,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [REG_WORD_W-1:0] word,
    input  logic                  write,
    input  logic [APB_DATA_W-1:0] wdata,
    output logic                  hit,
    output logic                  writable,
    output logic                  blocked,
    output logic [APB_DATA_W-1:0] rdata,
    output logic [   LOOP_TR-1:0] force_valid,
    output logic [COEF_IDX_W-1:0] force_index,
    output logic                  snap_req,
    output logic                  retrain,
    output logic [COEF_IDX_W-1:0] ec_read_index,
    output logic [COEF_IDX_W-1:0] ffe_read_index,
    output logic [COEF_IDX_W-1:0] dfe_read_index,
    output logic [COEF_IDX_W-1:0] bw_read_index,
    input  logic [    WORD_W-1:0] ec_read_data,
    input  logic [    WORD_W-1:0] ffe_read_data,
    input  logic [    WORD_W-1:0] dfe_read_data,
    input  logic [    WORD_W-1:0] agc_read_data,
    input  logic [    WORD_W-1:0] bw_read_data,
    input  logic [    WORD_W-1:0] ofs_read_data
);

  localparam logic [REG_WORD_W-1:0] EcFirst = reg_word(REG_EC_COEF_BASE);
  localparam logic [REG_WORD_W-1:0] FfeFirst = reg_word(REG_FFE_COEF_BASE);
  localparam logic [REG_WORD_W-1:0] DfeFirst = reg_word(REG_DFE_COEF_BASE);

  if (EC_TAP_COUNT > EC_COEF_WINDOW || FFE_TAP_COUNT > FFE_COEF_WINDOW ||
      DFE_TAP_COUNT > DFE_COEF_WINDOW) begin : g_window_check
    $error("tap count larger than its coefficient window");
  end

  typedef logic [LOOP_TR-1:0] loop_set_t;

  // Setup-phase decode of paddr
  logic [REG_WORD_W-1:0] setup_word;
  logic [REG_WORD_W-1:0] ec_offset;
  logic [REG_WORD_W-1:0] ffe_offset;
  logic [REG_WORD_W-1:0] dfe_offset;
  loop_set_t setup_target;
  logic setup_cmd;
  logic setup_write;
  logic [COEF_IDX_W-1:0] setup_index;

  assign setup_word = reg_word(paddr);
  assign ec_offset  = setup_word - EcFirst;
  assign ffe_offset = setup_word - FfeFirst;
  assign dfe_offset = setup_word - DfeFirst;

  always_comb begin
    setup_target = '0;
    setup_target[LOOP_EC] = (ec_offset < REG_WORD_W'(EC_TAP_COUNT)) ||
        (ec_offset == REG_WORD_W'(EC_TAIL_INDEX));
    setup_target[LOOP_FFE] = ffe_offset < REG_WORD_W'(FFE_TAP_COUNT);
    setup_target[LOOP_DFE] = dfe_offset < REG_WORD_W'(DFE_TAP_COUNT);
    setup_target[LOOP_AGC] = setup_word == reg_word(REG_AGC_GAIN);
    setup_target[LOOP_BW] = (setup_word == reg_word(REG_BW)) ||
        (setup_word == reg_word(REG_BW_TRAIN));
    setup_target[LOOP_OFS] = setup_word == reg_word(REG_OFFSET);
  end

  assign setup_cmd = setup_word == reg_word(REG_CMD);
  assign setup_write = capture && pwrite && !soft_reset;

  // Read indices follow paddr, so the unit's registered read_data is
  // ready in the access phase. Outside its window a loop reads index 0.
  assign ec_read_index = setup_target[LOOP_EC] ? COEF_IDX_W'(ec_offset) : '0;
  assign ffe_read_index = setup_target[LOOP_FFE] ? COEF_IDX_W'(ffe_offset) : '0;
  assign dfe_read_index = setup_target[LOOP_DFE] ? COEF_IDX_W'(dfe_offset) : '0;
  // Wander index 1 is the front-end correction, 0 the slicer correction
  assign bw_read_index = COEF_IDX_W'(setup_word == reg_word(REG_BW_TRAIN));
  assign setup_index = ec_read_index | ffe_read_index | dfe_read_index | bw_read_index;

  // Access-phase pulses and the decode they were made from
  loop_set_t target_q;
  logic cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= '0;
      cmd_q <= 1'b0;
      force_valid <= '0;
      force_index <= '0;
      snap_req <= 1'b0;
      retrain <= 1'b0;
    end else begin
      force_valid <= setup_write ? setup_target : '0;
      snap_req <= setup_write && setup_cmd && pwdata[CMD_SNAPSHOT];
      retrain <= setup_write && setup_cmd && pwdata[CMD_RETRAIN];
      if (capture) begin
        target_q <= setup_target;
        cmd_q <= setup_cmd;
        force_index <= setup_index;
      end
    end
  end

  logic [SNAP_SEQ_W-1:0] snap_seq;
  logic snap_valid;

  // Snapshot sequence count, wraps. The shadows are not trusted after a soft reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_seq   <= '0;
      snap_valid <= 1'b0;
    end else begin
      if (snap_req) begin
        snap_seq <= snap_seq + 1'b1;
      end
      if (soft_reset) begin
        snap_valid <= 1'b0;
      end else if (snap_req) begin
        snap_valid <= 1'b1;
      end
    end
  end

  // Access-phase response
  logic snap_status_hit;
  logic coef_target;
  logic state_target;
  logic cmd_acts;

  assign snap_status_hit = word == reg_word(REG_SNAP_STATUS);
  assign coef_target = target_q[LOOP_EC] || target_q[LOOP_FFE] || target_q[LOOP_DFE];
  assign state_target = target_q[LOOP_AGC] || target_q[LOOP_BW] || target_q[LOOP_OFS];
  assign cmd_acts = wdata[CMD_RETRAIN] || wdata[CMD_SNAPSHOT];

  assign hit = coef_target || state_target || cmd_q || snap_status_hit;
  assign writable = !snap_status_hit;
  assign blocked = coef_target || state_target || (write && cmd_q && cmd_acts);

  always_comb begin
    rdata = '0;
    if (snap_valid) begin
      if (target_q[LOOP_EC]) rdata = ec_read_data;
      if (target_q[LOOP_FFE]) rdata = ffe_read_data;
      if (target_q[LOOP_DFE]) rdata = dfe_read_data;
    end
    if (target_q[LOOP_AGC]) rdata = agc_read_data;
    if (target_q[LOOP_BW]) rdata = bw_read_data;
    if (target_q[LOOP_OFS]) rdata = ofs_read_data;
    if (snap_status_hit) begin
      rdata[SNAP_STATUS_SEQ_LSB+:SNAP_SEQ_W] = snap_seq;
      rdata[SNAP_STATUS_VALID] = snap_valid;
    end
  end

endmodule

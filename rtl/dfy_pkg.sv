// Shared widths, encodings, latencies, defaults and register map
package dfy_pkg;

  // Line-side widths
  localparam int unsigned ADC_W = 10;
  localparam int unsigned PI_W = 7;
  localparam int unsigned PI_STEPS = 1 << PI_W;

  // Ternary symbol code, shared by tx_symbol and rx_symbol
  typedef logic [1:0] sym_t;
  localparam sym_t SYM_ZERO = 2'b00;
  localparam sym_t SYM_POS = 2'b01;
  localparam sym_t SYM_ILLEGAL = 2'b10;
  localparam sym_t SYM_NEG = 2'b11;

  // Tap counts (unit parameters take these as defaults)
  localparam int unsigned EC_TAPS = 80;
  localparam int unsigned FFE_TAPS = 16;
  localparam int unsigned DFE_TAPS = 12;
  localparam int unsigned COEF_IDX_W = 7;

  // Number formats. SAMPLE is the pre-AGC domain in quarter ADC LSBs,
  // X is the AGC output in whole LSBs, Z is the slicer domain in quarter X LSBs.
  localparam int unsigned SAMPLE_W = 14;
  localparam int unsigned SAMPLE_FRAC = 2;
  localparam int unsigned X_W = 10;
  localparam int unsigned Z_W = 14;
  localparam int unsigned Z_FRAC = 2;
  localparam int unsigned ERR_W = Z_W;
  localparam int unsigned LEVEL_W = 12;

  localparam int unsigned EC_COEF_W = 24;
  localparam int unsigned EC_COEF_FRAC = 10;

  // The filter chain adds each coefficient rounded to EC_CHAIN_FRAC fraction bits
  localparam int unsigned EC_CHAIN_FRAC = 4;
  localparam int unsigned EC_CHAIN_W = EC_COEF_W - EC_COEF_FRAC + EC_CHAIN_FRAC;
  localparam logic signed [EC_CHAIN_W-1:0] EC_CHAIN_MAX = {1'b0, {(EC_CHAIN_W - 1) {1'b1}}};

  // Coefficient in the chain's format: rounded half up, clamped at the top
  function automatic logic signed [EC_CHAIN_W-1:0] ec_chain_round(
      input logic signed [EC_COEF_W-1:0] value);
    logic signed [EC_COEF_W:0] sum;
    sum = (EC_COEF_W + 1)'(value) + (EC_COEF_W + 1)'(1 << (EC_COEF_FRAC - EC_CHAIN_FRAC - 1));
    sum = sum >>> (EC_COEF_FRAC - EC_CHAIN_FRAC);
    return (sum > (EC_COEF_W + 1)'(EC_CHAIN_MAX)) ? EC_CHAIN_MAX : EC_CHAIN_W'(sum);
  endfunction

  // Echo tail section: pole 1 - 2^-k1 +/- 2^-k2, state u in symbol units
  localparam int unsigned EC_TAIL_K1_W = 4;
  localparam int unsigned EC_TAIL_K2_W = 5;
  localparam int unsigned EC_TAIL_U_W = 30;
  localparam int unsigned EC_TAIL_U_FRAC = 12;
  localparam int unsigned EC_TAIL_SHIFT_MARGIN = 3;
  // The tail gain's normalized step shift is lowered by NORM_TRAIN in training, where g's loop delay
  // is short, and raised by NORM_TRACK in tracking, where the slicer error's slow part makes g wander
  localparam int unsigned EC_TAIL_NORM_TRAIN = 3;
  localparam int unsigned EC_TAIL_NORM_TRACK = 4;
  // The normalized step takes 2E as at least K1 minus this, about the bit length of u's mean power,
  // so a small |u| never gets a larger step than a typical one
  localparam int unsigned EC_TAIL_NORM_FLOOR = 1;
  // Error bound of the tail gain's update: 2^CLIP_SHIFT times a running mean of the bounded error
  // magnitudes (LEVEL_SHIFT is both its averaging shift and its fraction bits), at least CLIP_MIN
  localparam int unsigned EC_TAIL_CLIP_SHIFT = 2;
  localparam int unsigned EC_TAIL_CLIP_MIN = 8;
  localparam int unsigned EC_TAIL_LEVEL_SHIFT = 8;
  // Fraction bits of the tail gain's accumulator below the 24-bit gain
  localparam int unsigned EC_TAIL_GAIN_EXTRA = 12;
  // The training wander step's shift is at least K1 minus this, so its corner stays within about two
  // octaves of the tail pole and g keeps the error of the tail's band
  localparam int unsigned EC_TAIL_WANDER_OCTAVES = 2;

  localparam int unsigned FFE_COEF_W = 16;
  localparam int unsigned FFE_COEF_FRAC = 14;
  localparam int unsigned FFE_ACC_W = 24;
  localparam int unsigned FFE_POS_W = 4;

  localparam int unsigned DFE_ACC_W = 20;
  localparam int unsigned DFE_COEF_FRAC = 6;

  localparam int unsigned AGC_GAIN_W = 14;
  localparam int unsigned AGC_GAIN_FRAC = 10;

  localparam int unsigned BW_ACC_W = 24;
  localparam int unsigned OFS_ACC_W = 24;

  localparam int unsigned PHASE_FRAC_W = 16;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned FREQ_FRAC_W = 8;

  localparam int unsigned MSE_W = 20;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned WORD_W = 32;

  // Pipeline latencies in clocks, from a unit's input port to its output
  // register. FFE latency adds the main-tap position on top of LAT_FFE_PIPE.
  localparam int unsigned LAT_FE = 5;
  localparam int unsigned LAT_FE_ECHO = 2;
  localparam int unsigned LAT_FE_RESIDUAL = 3;
  localparam int unsigned LAT_FFE_PIPE = 4;
  localparam int unsigned LAT_DFE = 2;
  localparam int unsigned LAT_RX_OUT = 1;
  localparam int unsigned LAT_AFE_NOMINAL = 2;

  function automatic int unsigned lat_ffe(input int unsigned main_pos);
    return LAT_FFE_PIPE + main_pos;
  endfunction

  function automatic int unsigned lat_rx(input int unsigned main_pos);
    return LAT_FE + lat_ffe(main_pos) + LAT_DFE + LAT_RX_OUT;
  endfunction

  // Timing loop: detector alignment behind the FE output, then steps, phase and code registers
  localparam int unsigned LAT_TR_DET = LAT_FFE_PIPE + LAT_DFE;
  localparam int unsigned LAT_TR_LOOP = 3;

  function automatic int unsigned lat_tr_loop(input int unsigned main_pos);
    return LAT_AFE_NOMINAL + LAT_FE + lat_ffe(main_pos) + LAT_DFE + LAT_TR_LOOP;
  endfunction

  // Adaptation loops
  typedef enum logic [2:0] {
    LOOP_EC  = 3'd0,
    LOOP_FFE = 3'd1,
    LOOP_DFE = 3'd2,
    LOOP_AGC = 3'd3,
    LOOP_BW  = 3'd4,
    LOOP_OFS = 3'd5,
    LOOP_TR  = 3'd6
  } loop_e;
  localparam int unsigned NUM_LOOPS = 7;

  // Loop modes. TRAIN is the start-up error of each loop (echo residual,
  // blind FFE, blind AGC level, baseline wander on the residual, timing search),
  // TRACK the decision-directed one, TRACK_FD adds the full-duplex rules.
  typedef enum logic [1:0] {
    MODE_HOLD     = 2'd0,
    MODE_TRAIN    = 2'd1,
    MODE_TRACK    = 2'd2,
    MODE_TRACK_FD = 2'd3
  } loop_mode_e;

  // Gear schedules
  localparam int unsigned GEAR_COUNT = 4;
  localparam int unsigned GEAR_IDX_W = 2;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DWELL_W = 16;
  localparam int unsigned DWELL_UNIT_LOG2 = 4;

  typedef struct packed {
    logic [DWELL_W-1:0] dwell;
    logic [SHIFT_W-1:0] shift2;
    logic [SHIFT_W-1:0] shift;
  } gear_t;

  typedef enum logic [2:0] {
    SCHED_EC_TRAIN = 3'd0,
    SCHED_EC_TRACK = 3'd1,
    SCHED_FFE      = 3'd2,
    SCHED_DFE      = 3'd3,
    SCHED_AGC      = 3'd4,
    SCHED_BW       = 3'd5,
    SCHED_OFS      = 3'd6,
    SCHED_TR       = 3'd7
  } sched_e;
  localparam int unsigned NUM_SCHED = 8;

  typedef gear_t [GEAR_COUNT-1:0] gear_table_t;

  // Sequencer states as seen in STATUS.STATE
  typedef enum logic [3:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_WAIT       = 4'd1,
    SEQ_ECHO_TRAIN = 4'd2,
    SEQ_ACQ_BLIND  = 4'd3,
    SEQ_ACQ_DD     = 4'd4,
    SEQ_SEARCH     = 4'd5,
    SEQ_HOLDOVER   = 4'd6,
    SEQ_RESUME     = 4'd7,
    SEQ_QUALIFY    = 4'd8,
    SEQ_LINK_UP    = 4'd9,
    SEQ_LOSS       = 4'd10,
    SEQ_MANUAL     = 4'd15
  } seq_state_e;

  localparam int unsigned TX_ACTIVE_WINDOW = 32;

  // Training failure reasons, sticky in TRAIN_FAIL
  localparam int unsigned FAIL_ECHO_TIMEOUT = 0;
  localparam int unsigned FAIL_FAR_END_IN_ECHO = 1;
  localparam int unsigned FAIL_ACQ_TIMEOUT = 2;
  localparam int unsigned FAIL_SEARCH = 3;
  localparam int unsigned FAIL_QUALIFY_TIMEOUT = 4;
  localparam int unsigned FAIL_W = 5;

  // Configuration bundles driven by the register bank
  typedef struct packed {
    logic [4:0] bulk_delay;
    logic [SHIFT_W-1:0] leak_shift;
    logic [15:0] leak_interval;
    logic [EC_TAIL_K1_W-1:0] tail_k1;
    logic [EC_TAIL_K2_W-1:0] tail_k2;
    logic tail_add;
  } ec_cfg_t;

  typedef struct packed {
    logic [FFE_POS_W-1:0]  main_pos;
    logic [FFE_COEF_W-1:0] main_value;
    logic [SHIFT_W-1:0]    leak_shift;
    logic [15:0]           leak_interval;
  } ffe_cfg_t;

  typedef struct packed {
    logic [LEVEL_W-1:0] slicer_level;
    logic [ERR_W-2:0]   large_err_thresh;
    logic [SHIFT_W-1:0] leak_shift;
    logic [15:0]        leak_interval;
  } dfe_cfg_t;

  typedef struct packed {
    logic [X_W-2:0]        agc_target;
    logic [AGC_GAIN_W-1:0] agc_gain_init;
    logic                  agc_force_en;
    logic [AGC_GAIN_W-1:0] agc_force_gain;
  } fe_cfg_t;

  typedef struct packed {
    logic            force_en;
    logic [PI_W-1:0] force_code;
    logic [PI_W-1:0] hysteresis;
    logic [3:0]      dead_band;
    logic [3:0]      freq_limit;
    logic [15:0]     search_dwell;
  } tr_cfg_t;

  typedef struct packed {
    gear_table_t [NUM_SCHED-1:0] gears;
    logic [DWELL_W-1:0]          win_timeout_echo;
    logic [DWELL_W-1:0]          win_timeout_acq;
    logic [DWELL_W-1:0]          win_timeout_qualify;
    logic [3:0]                  mse_shift;
    logic [MSE_W-1:0]            dd_thresh;
    logic [MSE_W-1:0]            qual_thresh;
    logic [DWELL_W-1:0]          qual_time;
    logic [MSE_W-1:0]            loss_thresh;
    logic [DWELL_W-1:0]          loss_time;
    logic [Z_W-2:0]              level_min;
    logic [MSE_W-1:0]            far_end_thresh;
  } seq_cfg_t;

  // Manual mode: every loop mode and one gear index come from MANUAL_MODE
  typedef struct packed {
    logic [GEAR_IDX_W-1:0] gear;
    loop_mode_e [NUM_LOOPS-1:0] mode;
  } manual_cfg_t;

  typedef struct packed {
    logic enable;
    logic manual;
    logic retrain;
  } ctrl_t;

  typedef struct packed {
    seq_state_e        state;
    logic              link_ok;
    logic              role_master;
    logic [MSE_W-1:0]  mse;
    logic [Z_W-2:0]    level;
    logic [FAIL_W-1:0] fail_event;
    logic              link_up_event;
    logic              link_loss_event;
    logic              retrain_event;
    logic              retrain_busy;
  } seq_status_t;

  // Register map, byte addresses of 32-bit words
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned REG_WORD_W = APB_ADDR_W - 2;

  // Word address of a register, paddr[1:0] ignored
  function automatic logic [REG_WORD_W-1:0] reg_word(input logic [APB_ADDR_W-1:0] byte_addr);
    return REG_WORD_W'(byte_addr >> 2);
  endfunction

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FREEZE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FORCE_PI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_FORCE_AGC = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_MANUAL_MODE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TRAIN_FAIL = 12'h028;

  localparam logic [APB_ADDR_W-1:0] REG_EC_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_EC_LEAK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FFE_CFG = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_FFE_LEAK = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_DFE_CFG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DFE_LEAK = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_CFG = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_TR_CFG = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_TIMEOUT_ECHO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_TIMEOUT_ACQ = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_TIMEOUT_QUALIFY = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_MSE_CFG = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_DD_THRESH = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_QUAL_THRESH = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_QUAL_TIME = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_LOSS_THRESH = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_LOSS_TIME = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_LEVEL_MIN = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_FAR_END_THRESH = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_EC_TAIL = 12'h08C;

  // Gear table: REG_GEAR_BASE + 16 * schedule + 4 * gear
  localparam logic [APB_ADDR_W-1:0] REG_GEAR_BASE = 12'h100;

  localparam logic [APB_ADDR_W-1:0] REG_MSE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_LEVEL = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_GAIN = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_BW = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_PI_CODE = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_STATUS = 12'h21C;
  localparam logic [APB_ADDR_W-1:0] REG_BW_TRAIN = 12'h220;

  // Saturating counters: REG_CNT_BASE + 4 * index, cleared through REG_CNT_CLEAR
  typedef enum logic [3:0] {
    CNT_LINK_LOSS  = 4'd0,
    CNT_RETRAIN    = 4'd1,
    CNT_ADC_CLIP   = 4'd2,
    CNT_SAT_EC     = 4'd3,
    CNT_SAT_FFE    = 4'd4,
    CNT_SAT_DFE    = 4'd5,
    CNT_SAT_FE     = 4'd6,
    CNT_SAT_TR     = 4'd7,
    CNT_ILLEGAL_TX = 4'd8,
    CNT_LARGE_ERR  = 4'd9,
    CNT_SLIP_FWD   = 4'd10,
    CNT_SLIP_BWD   = 4'd11
  } cnt_e;
  localparam int unsigned NUM_CNT = 12;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR = 12'h37C;

  // Coefficient window: reads return the snapshot, writes force the live tap
  localparam logic [APB_ADDR_W-1:0] REG_EC_COEF_BASE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_FFE_COEF_BASE = 12'hA00;
  localparam logic [APB_ADDR_W-1:0] REG_DFE_COEF_BASE = 12'hA80;

  localparam logic [31:0] ID_VALUE = 32'hDF5E_0100;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SOFT_RESET = 1;
  localparam int unsigned CTRL_MANUAL = 2;

  // CMD fields (write one to act)
  localparam int unsigned CMD_RETRAIN = 0;
  localparam int unsigned CMD_SNAPSHOT = 1;

  // IRQ bits
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_SNAP_DONE = 2;
  localparam int unsigned IRQ_CNT_SAT = 3;
  localparam int unsigned IRQ_TRAIN_FAIL = 4;
  localparam int unsigned IRQ_SLIP = 5;
  localparam int unsigned IRQ_W = 6;

  // Register fields. A single-bit field gives its bit position, a wider
  // field its LSB and width (widths of config fields follow the cfg structs).
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_STATE_W = 4;
  localparam int unsigned STATUS_LINK_OK = 4;
  localparam int unsigned STATUS_ROLE_MASTER = 5;
  localparam int unsigned STATUS_RETRAIN_BUSY = 6;

  localparam int unsigned FORCE_ENABLE = 31;
  localparam int unsigned FORCE_PI_CODE_LSB = 0;
  localparam int unsigned FORCE_AGC_GAIN_LSB = 0;

  // MANUAL_MODE holds the mode of loop l at bit MANUAL_MODE_LOOP_W * l
  localparam int unsigned MANUAL_MODE_LOOP_W = 2;
  localparam int unsigned MANUAL_MODE_GEAR_LSB = 16;

  localparam int unsigned EC_CFG_BULK_LSB = 0;
  localparam int unsigned EC_BULK_W = 5;
  localparam int unsigned EC_TAIL_K1_LSB = 0;
  localparam int unsigned EC_TAIL_K2_LSB = 8;
  localparam int unsigned EC_TAIL_ADD = 16;
  localparam int unsigned LEAK_SHIFT_LSB = 0;
  localparam int unsigned LEAK_INTERVAL_LSB = 16;
  localparam int unsigned LEAK_INTERVAL_W = 16;
  localparam int unsigned FFE_CFG_MAIN_VALUE_LSB = 0;
  localparam int unsigned FFE_CFG_MAIN_POS_LSB = 16;
  localparam int unsigned DFE_CFG_LEVEL_LSB = 0;
  localparam int unsigned DFE_CFG_LARGE_ERR_LSB = 16;
  localparam int unsigned AGC_CFG_TARGET_LSB = 0;
  localparam int unsigned AGC_CFG_GAIN_INIT_LSB = 16;
  localparam int unsigned TR_CFG_HYST_LSB = 0;
  localparam int unsigned TR_CFG_DEAD_BAND_LSB = 8;
  localparam int unsigned TR_DEAD_BAND_W = 4;
  localparam int unsigned TR_CFG_FREQ_LIMIT_LSB = 12;
  localparam int unsigned TR_FREQ_LIMIT_W = 4;

  // One step of the frequency limit is 2^17 LSB of freq, 61 ppm
  localparam int unsigned TR_FREQ_LIMIT_SHIFT = 17;
  localparam int unsigned TR_CFG_SEARCH_DWELL_LSB = 16;
  localparam int unsigned TR_SEARCH_DWELL_W = 16;

  // Full-duplex tracking: dead band dwell in cycles, the frequency (30.5 ppm) above which the
  // slave's code only steps in the direction of freq, and the slave's frequency nudge per step
  // (0.24 ppm, a time constant of 2^24 / 512 symbols)
  localparam int unsigned TR_BAND_DWELL_W = 12;
  localparam int unsigned TR_BAND_DWELL = 1 << TR_BAND_DWELL_W;
  localparam int unsigned TR_ONE_WAY_FREQ = 1 << 16;
  localparam int unsigned TR_FREQ_NUDGE = 512;
  localparam int unsigned MSE_SHIFT_W = 4;

  // Gear word at REG_GEAR_BASE + GEAR_SCHED_STRIDE * schedule + 4 * gear
  localparam int unsigned GEAR_SCHED_STRIDE = 16;
  localparam int unsigned GEAR_SHIFT_LSB = 0;
  localparam int unsigned GEAR_SHIFT2_LSB = 8;
  localparam int unsigned GEAR_DWELL_LSB = 16;

  localparam int unsigned SNAP_STATUS_SEQ_LSB = 0;
  localparam int unsigned SNAP_SEQ_W = 16;
  localparam int unsigned SNAP_STATUS_VALID = 16;

  // Words reserved for each coefficient window (the tap count uses the first ones)
  localparam int unsigned EC_COEF_WINDOW = 128;

  // The tail gain sits in the last word of the echo window, whatever the tap count
  localparam int unsigned EC_TAIL_INDEX = EC_COEF_WINDOW - 1;
  localparam int unsigned FFE_COEF_WINDOW = 32;
  localparam int unsigned DFE_COEF_WINDOW = 32;

  // Register defaults
  localparam logic [4:0] EC_BULK_DEF = 5'd2;
  localparam logic [FFE_POS_W-1:0] FFE_MAIN_POS_DEF = 4'd3;
  localparam logic [FFE_COEF_W-1:0] FFE_MAIN_VALUE_DEF = 16'd16384;
  localparam logic [LEVEL_W-1:0] SLICER_LEVEL_DEF = 12'd512;
  localparam logic [ERR_W-2:0] LARGE_ERR_DEF = 13'd192;
  localparam logic [X_W-2:0] AGC_TARGET_DEF = 9'd100;
  localparam logic [AGC_GAIN_W-1:0] AGC_GAIN_INIT_DEF = 14'd1024;
  localparam logic [PI_W-1:0] TR_HYST_DEF = 7'd3;
  localparam logic [3:0] TR_DEAD_BAND_DEF = 4'd1;
  localparam logic [3:0] TR_FREQ_LIMIT_DEF = 4'd4;
  localparam logic [15:0] TR_SEARCH_DWELL_DEF = 16'd512;
  localparam logic [SHIFT_W-1:0] LEAK_SHIFT_DEF = 5'd0;
  localparam logic [15:0] LEAK_INTERVAL_DEF = 16'd256;
  localparam logic [DWELL_W-1:0] TIMEOUT_ECHO_DEF = 16'd2500;
  localparam logic [DWELL_W-1:0] TIMEOUT_ACQ_DEF = 16'd2500;
  localparam logic [DWELL_W-1:0] TIMEOUT_QUALIFY_DEF = 16'd2500;
  localparam logic [3:0] MSE_SHIFT_DEF = 4'd7;
  localparam logic [MSE_W-1:0] DD_THRESH_DEF = 20'd20000;
  localparam logic [MSE_W-1:0] QUAL_THRESH_DEF = 20'd1388;
  localparam logic [DWELL_W-1:0] QUAL_TIME_DEF = 16'd64;
  localparam logic [MSE_W-1:0] LOSS_THRESH_DEF = 20'd8000;
  localparam logic [DWELL_W-1:0] LOSS_TIME_DEF = 16'd32;
  localparam logic [Z_W-2:0] LEVEL_MIN_DEF = 13'd128;
  localparam logic [MSE_W-1:0] FAR_END_THRESH_DEF = 20'd400;

  // Gear defaults, one row per schedule, written gear 3 down to gear 0
  function automatic gear_t gear(input logic [SHIFT_W-1:0] shift, input logic [SHIFT_W-1:0] shift2,
                                 input logic [DWELL_W-1:0] dwell);
    gear_t g;
    g.shift  = shift;
    g.shift2 = shift2;
    g.dwell  = dwell;
    return g;
  endfunction

  function automatic gear_table_t gear_defaults(input sched_e sched);
    gear_table_t t;
    case (sched)
      SCHED_EC_TRAIN:
      t = {
        gear(5'd13, 5'd0, 16'd0),
        gear(5'd11, 5'd0, 16'd256),
        gear(5'd9, 5'd0, 16'd128),
        gear(5'd7, 5'd0, 16'd64)
      };
      SCHED_EC_TRACK:
      t = {
        gear(5'd11, 5'd0, 16'd0),
        gear(5'd11, 5'd0, 16'd256),
        gear(5'd11, 5'd0, 16'd256),
        gear(5'd11, 5'd0, 16'd128)
      };
      SCHED_FFE:
      t = {
        gear(5'd9, 5'd0, 16'd0),
        gear(5'd9, 5'd0, 16'd256),
        gear(5'd9, 5'd0, 16'd256),
        gear(5'd8, 5'd0, 16'd128)
      };
      SCHED_DFE:
      t = {
        gear(5'd8, 5'd0, 16'd0),
        gear(5'd8, 5'd0, 16'd256),
        gear(5'd8, 5'd0, 16'd256),
        gear(5'd8, 5'd0, 16'd128)
      };
      SCHED_AGC:
      t = {
        gear(5'd12, 5'd0, 16'd0),
        gear(5'd10, 5'd0, 16'd256),
        gear(5'd9, 5'd0, 16'd128),
        gear(5'd8, 5'd0, 16'd64)
      };
      SCHED_BW:
      t = {
        gear(5'd4, 5'd0, 16'd0),
        gear(5'd4, 5'd0, 16'd256),
        gear(5'd3, 5'd0, 16'd128),
        gear(5'd3, 5'd0, 16'd64)
      };
      SCHED_OFS:
      t = {
        gear(5'd15, 5'd0, 16'd0),
        gear(5'd13, 5'd0, 16'd256),
        gear(5'd12, 5'd0, 16'd256),
        gear(5'd11, 5'd0, 16'd128)
      };
      SCHED_TR:
      t = {
        gear(5'd12, 5'd24, 16'd0),
        gear(5'd10, 5'd20, 16'd256),
        gear(5'd8, 5'd16, 16'd256),
        gear(5'd6, 5'd13, 16'd128)
      };
      default: t = '0;
    endcase
    return t;
  endfunction

  // Saturation helpers
  function automatic logic signed [Z_W-1:0] sat_z(input logic signed [31:0] value);
    localparam logic signed [31:0] MaxZ = (32'sd1 <<< (Z_W - 1)) - 1;
    if (value > MaxZ) return Z_W'(MaxZ);
    if (value < -MaxZ - 1) return Z_W'(-MaxZ - 1);
    return Z_W'(value);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(input logic signed [31:0] value);
    localparam logic signed [31:0] MaxS = (32'sd1 <<< (SAMPLE_W - 1)) - 1;
    if (value > MaxS) return SAMPLE_W'(MaxS);
    if (value < -MaxS - 1) return SAMPLE_W'(-MaxS - 1);
    return SAMPLE_W'(value);
  endfunction

  function automatic logic signed [2:0] sym_to_int(input sym_t s);
    case (s)
      SYM_POS: return 3'sd1;
      SYM_NEG: return -3'sd1;
      default: return 3'sd0;
    endcase
  endfunction

  function automatic sym_t int_to_sym(input logic signed [1:0] v);
    if (v > 0) return SYM_POS;
    if (v < 0) return SYM_NEG;
    return SYM_ZERO;
  endfunction

endpackage

`timescale 1ns / 10ps
// Gate-level check from X of a routed unit or the synthesized top, picked with DFY_GLS_<NAME>
module dfy_gls_tb;
  import dfy_pkg::*;

  localparam int ResetCycles = 16;
  localparam int RunCycles = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #7.5 clk = ~clk;

  // Random bits for the widest input bundle
  function automatic logic [1023:0] noise();
    for (int word = 0; word < 32; word++) noise[32*word+:32] = $urandom;
  endfunction

`ifdef DFY_GLS_FRONTEND
  logic [ADC_W-1:0] adc_data;
  logic signed [SAMPLE_W-1:0] echo_estimate;
  wire signed [SAMPLE_W-1:0] echo_residual;
  wire sample_valid;
  wire signed [X_W-1:0] sample_data;
  wire signed [Z_W-1:0] sample_bw_slicer;
  logic err_valid;
  logic [$bits(sym_t)-1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;
  logic [$bits(loop_mode_e)-1:0] agc_loop_mode;
  logic [SHIFT_W-1:0] agc_loop_shift;
  logic agc_loop_restart;
  logic agc_loop_freeze;
  logic agc_loop_force_valid;
  logic [COEF_IDX_W-1:0] agc_loop_force_index;
  logic [WORD_W-1:0] agc_loop_force_data;
  logic agc_loop_snap_req;
  logic [COEF_IDX_W-1:0] agc_loop_read_index;
  wire [WORD_W-1:0] agc_loop_read_data;
  wire agc_loop_sat_event;
  logic [$bits(loop_mode_e)-1:0] bw_loop_mode;
  logic [SHIFT_W-1:0] bw_loop_shift;
  logic bw_loop_restart;
  logic bw_loop_freeze;
  logic bw_loop_force_valid;
  logic [COEF_IDX_W-1:0] bw_loop_force_index;
  logic [WORD_W-1:0] bw_loop_force_data;
  logic bw_loop_snap_req;
  logic [COEF_IDX_W-1:0] bw_loop_read_index;
  wire [WORD_W-1:0] bw_loop_read_data;
  wire bw_loop_sat_event;
  logic [$bits(loop_mode_e)-1:0] ofs_loop_mode;
  logic [SHIFT_W-1:0] ofs_loop_shift;
  logic ofs_loop_restart;
  logic ofs_loop_freeze;
  logic ofs_loop_force_valid;
  logic [COEF_IDX_W-1:0] ofs_loop_force_index;
  logic [WORD_W-1:0] ofs_loop_force_data;
  logic ofs_loop_snap_req;
  logic [COEF_IDX_W-1:0] ofs_loop_read_index;
  wire [WORD_W-1:0] ofs_loop_read_data;
  wire ofs_loop_sat_event;
  logic timing_role_master;
  logic timing_slip_fwd;
  logic timing_slip_bwd;
  logic [$bits(fe_cfg_t)-1:0] cfg_fe;
  logic [$bits(dfe_cfg_t)-1:0] cfg_dfe;
  logic [$bits(ec_cfg_t)-1:0] cfg_ec;
  wire cfg_adc_clip;

  task automatic drive_inputs(input bit random);
    {
      adc_data,
      echo_estimate,
      err_valid,
      err_decision,
      err_slicer_in,
      err_error,
      agc_loop_mode,
      agc_loop_shift,
      agc_loop_restart,
      agc_loop_freeze,
      agc_loop_force_valid,
      agc_loop_force_index,
      agc_loop_force_data,
      agc_loop_snap_req,
      agc_loop_read_index,
      bw_loop_mode,
      bw_loop_shift,
      bw_loop_restart,
      bw_loop_freeze,
      bw_loop_force_valid,
      bw_loop_force_index,
      bw_loop_force_data,
      bw_loop_snap_req,
      bw_loop_read_index,
      ofs_loop_mode,
      ofs_loop_shift,
      ofs_loop_restart,
      ofs_loop_freeze,
      ofs_loop_force_valid,
      ofs_loop_force_index,
      ofs_loop_force_data,
      ofs_loop_snap_req,
      ofs_loop_read_index,
      timing_role_master,
      timing_slip_fwd,
      timing_slip_bwd,
      cfg_fe,
      cfg_dfe,
      cfg_ec
    } <= random ? noise() : '0;
  endtask

  wire [$bits(
{
      sample_valid,
      agc_loop_sat_event,
      bw_loop_sat_event,
      ofs_loop_sat_event,
      cfg_adc_clip
    }
)-1:0] control = {
    sample_valid, agc_loop_sat_event, bw_loop_sat_event, ofs_loop_sat_event, cfg_adc_clip
  };
  wire [$bits(
{
      echo_residual,
      sample_data,
      sample_bw_slicer,
      agc_loop_read_data,
      bw_loop_read_data,
      ofs_loop_read_data
    }
)-1:0] data = {
    echo_residual,
    sample_data,
    sample_bw_slicer,
    agc_loop_read_data,
    bw_loop_read_data,
    ofs_loop_read_data
  };

  dfy_pnr_frontend u_dut (.*);

`elsif DFY_GLS_ECHO_CANCELLER
  logic [$bits(sym_t)-1:0] tx_symbol;
  wire signed [SAMPLE_W-1:0] echo_estimate;
  logic signed [SAMPLE_W-1:0] echo_residual;
  logic err_valid;
  logic [$bits(sym_t)-1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;
  logic [$bits(loop_mode_e)-1:0] loop_mode;
  logic [SHIFT_W-1:0] loop_shift;
  logic loop_restart;
  logic loop_freeze;
  logic loop_force_valid;
  logic [COEF_IDX_W-1:0] loop_force_index;
  logic [WORD_W-1:0] loop_force_data;
  logic loop_snap_req;
  logic [COEF_IDX_W-1:0] loop_read_index;
  wire [WORD_W-1:0] loop_read_data;
  wire loop_sat_event;
  logic timing_role_master;
  logic timing_slip_fwd;
  logic timing_slip_bwd;
  logic [$bits(ec_cfg_t)-1:0] cfg_ec;
  logic [$bits(ffe_cfg_t)-1:0] cfg_ffe;
  logic cfg_tx_active;
  wire cfg_tx_illegal;

  task automatic drive_inputs(input bit random);
    {
      tx_symbol,
      echo_residual,
      err_valid,
      err_decision,
      err_slicer_in,
      err_error,
      loop_mode,
      loop_shift,
      loop_restart,
      loop_freeze,
      loop_force_valid,
      loop_force_index,
      loop_force_data,
      loop_snap_req,
      loop_read_index,
      timing_role_master,
      timing_slip_fwd,
      timing_slip_bwd,
      cfg_ec,
      cfg_ffe,
      cfg_tx_active
    } <= random ? noise() : '0;
  endtask

  wire [$bits({loop_sat_event, cfg_tx_illegal})-1:0] control = {loop_sat_event, cfg_tx_illegal};
  wire [ $bits({echo_estimate, loop_read_data})-1:0] data = {echo_estimate, loop_read_data};

  dfy_pnr_echo_canceller u_dut (.*);

`elsif DFY_GLS_FFE
  logic sample_valid;
  logic signed [X_W-1:0] sample_data;
  wire eq_valid;
  wire signed [Z_W-1:0] eq_data;
  logic err_valid;
  logic [$bits(sym_t)-1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;
  logic [$bits(loop_mode_e)-1:0] loop_mode;
  logic [SHIFT_W-1:0] loop_shift;
  logic loop_restart;
  logic loop_freeze;
  logic loop_force_valid;
  logic [COEF_IDX_W-1:0] loop_force_index;
  logic [WORD_W-1:0] loop_force_data;
  logic loop_snap_req;
  logic [COEF_IDX_W-1:0] loop_read_index;
  wire [WORD_W-1:0] loop_read_data;
  wire loop_sat_event;
  logic [$bits(ffe_cfg_t)-1:0] cfg_ffe;

  task automatic drive_inputs(input bit random);
    {
      sample_valid,
      sample_data,
      err_valid,
      err_decision,
      err_slicer_in,
      err_error,
      loop_mode,
      loop_shift,
      loop_restart,
      loop_freeze,
      loop_force_valid,
      loop_force_index,
      loop_force_data,
      loop_snap_req,
      loop_read_index,
      cfg_ffe
    } <= random ? noise() : '0;
  endtask

  wire [$bits({eq_valid, loop_sat_event})-1:0] control = {eq_valid, loop_sat_event};
  wire [ $bits({eq_data, loop_read_data})-1:0] data = {eq_data, loop_read_data};

  dfy_pnr_ffe u_dut (.*);

`elsif DFY_GLS_DFE_SLICER
  logic eq_valid;
  logic signed [Z_W-1:0] eq_data;
  logic signed [Z_W-1:0] sample_bw_slicer;
  wire err_valid;
  wire [$bits(sym_t)-1:0] err_decision;
  wire signed [Z_W-1:0] err_slicer_in;
  wire signed [ERR_W-1:0] err_error;
  logic [$bits(loop_mode_e)-1:0] loop_mode;
  logic [SHIFT_W-1:0] loop_shift;
  logic loop_restart;
  logic loop_freeze;
  logic loop_force_valid;
  logic [COEF_IDX_W-1:0] loop_force_index;
  logic [WORD_W-1:0] loop_force_data;
  logic loop_snap_req;
  logic [COEF_IDX_W-1:0] loop_read_index;
  wire [WORD_W-1:0] loop_read_data;
  wire loop_sat_event;
  logic [$bits(dfe_cfg_t)-1:0] cfg_dfe;
  wire cfg_large_err;

  task automatic drive_inputs(input bit random);
    {
      eq_valid,
      eq_data,
      sample_bw_slicer,
      loop_mode,
      loop_shift,
      loop_restart,
      loop_freeze,
      loop_force_valid,
      loop_force_index,
      loop_force_data,
      loop_snap_req,
      loop_read_index,
      cfg_dfe
    } <= random ? noise() : '0;
  endtask

  wire [$bits(
{
      err_valid,
      err_decision,
      loop_sat_event,
      cfg_large_err
    }
)-1:0] control = {
    err_valid, err_decision, loop_sat_event, cfg_large_err
  };
  wire [$bits(
{err_slicer_in, err_error, loop_read_data}
)-1:0] data = {
    err_slicer_in, err_error, loop_read_data
  };

  dfy_pnr_dfe_slicer u_dut (.*);

`elsif DFY_GLS_TIMING_RECOVERY
  wire dsp_rst_n = rst_n;
  logic sample_valid;
  logic signed [X_W-1:0] sample_data;
  logic err_valid;
  logic [$bits(sym_t)-1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;
  logic [$bits(loop_mode_e)-1:0] timing_mode;
  logic [SHIFT_W-1:0] timing_kp_shift;
  logic [SHIFT_W-1:0] timing_ki_shift;
  logic timing_clear_int;
  logic timing_cold_start;
  logic timing_role_master;
  logic timing_freeze;
  wire [PI_W-1:0] timing_pi_code;
  wire signed [FREQ_W-1:0] timing_freq;
  wire timing_search_done;
  wire timing_slip_fwd;
  wire timing_slip_bwd;
  wire timing_sat_event;
  logic [$bits(tr_cfg_t)-1:0] cfg_tr;
  logic [$bits(ffe_cfg_t)-1:0] cfg_ffe;

  task automatic drive_inputs(input bit random);
    {
      sample_valid,
      sample_data,
      err_valid,
      err_decision,
      err_slicer_in,
      err_error,
      timing_mode,
      timing_kp_shift,
      timing_ki_shift,
      timing_clear_int,
      timing_cold_start,
      timing_role_master,
      timing_freeze,
      cfg_tr,
      cfg_ffe
    } <= random ? noise() : '0;
  endtask

  wire [$bits(
{
      timing_pi_code,
      timing_search_done,
      timing_slip_fwd,
      timing_slip_bwd,
      timing_sat_event
    }
)-1:0] control = {
    timing_pi_code, timing_search_done, timing_slip_fwd, timing_slip_bwd, timing_sat_event
  };
  wire [$bits({timing_freq})-1:0] data = {timing_freq};

  dfy_pnr_timing_recovery u_dut (.*);

`elsif DFY_GLS_SEQUENCER
  logic role_master;
  logic [$bits(sym_t)-1:0] tx_symbol;
  logic err_valid;
  logic [$bits(sym_t)-1:0] err_decision;
  logic signed [Z_W-1:0] err_slicer_in;
  logic signed [ERR_W-1:0] err_error;
  logic signed [SAMPLE_W-1:0] echo_estimate;
  logic signed [SAMPLE_W-1:0] echo_residual;
  logic sample_valid;
  logic signed [X_W-1:0] sample_data;
  logic signed [Z_W-1:0] sample_bw_slicer;
  wire [$bits(loop_mode_e)-1:0] ec_loop_mode;
  wire [SHIFT_W-1:0] ec_loop_shift;
  wire ec_loop_restart;
  logic ec_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] ffe_loop_mode;
  wire [SHIFT_W-1:0] ffe_loop_shift;
  wire ffe_loop_restart;
  logic ffe_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] dfe_loop_mode;
  wire [SHIFT_W-1:0] dfe_loop_shift;
  wire dfe_loop_restart;
  logic dfe_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] agc_loop_mode;
  wire [SHIFT_W-1:0] agc_loop_shift;
  wire agc_loop_restart;
  logic agc_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] bw_loop_mode;
  wire [SHIFT_W-1:0] bw_loop_shift;
  wire bw_loop_restart;
  logic bw_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] ofs_loop_mode;
  wire [SHIFT_W-1:0] ofs_loop_shift;
  wire ofs_loop_restart;
  logic ofs_loop_freeze;
  wire [$bits(loop_mode_e)-1:0] timing_mode;
  wire [SHIFT_W-1:0] timing_kp_shift;
  wire [SHIFT_W-1:0] timing_ki_shift;
  wire timing_clear_int;
  wire timing_cold_start;
  wire timing_role_master;
  logic timing_search_done;
  logic timing_slip_fwd;
  logic timing_slip_bwd;
  logic [$bits(ctrl_t)-1:0] cfg_ctrl;
  logic [$bits(manual_cfg_t)-1:0] cfg_manual;
  logic [$bits(seq_cfg_t)-1:0] cfg_seq;
  logic [$bits(ffe_cfg_t)-1:0] cfg_ffe;
  wire [$bits(seq_status_t)-1:0] cfg_status;
  wire cfg_tx_active;
  wire [$bits(sym_t)-1:0] rx_symbol;
  wire rx_valid;
  wire link_ok;

  task automatic drive_inputs(input bit random);
    {
      role_master,
      tx_symbol,
      err_valid,
      err_decision,
      err_slicer_in,
      err_error,
      echo_estimate,
      echo_residual,
      sample_valid,
      sample_data,
      sample_bw_slicer,
      ec_loop_freeze,
      ffe_loop_freeze,
      dfe_loop_freeze,
      agc_loop_freeze,
      bw_loop_freeze,
      ofs_loop_freeze,
      timing_search_done,
      timing_slip_fwd,
      timing_slip_bwd,
      cfg_ctrl,
      cfg_manual,
      cfg_seq,
      cfg_ffe
    } <= random ? noise() : '0;
  endtask

  wire [$bits(
{
      ec_loop_mode,
      ec_loop_shift,
      ec_loop_restart,
      ffe_loop_mode,
      ffe_loop_shift,
      ffe_loop_restart,
      dfe_loop_mode,
      dfe_loop_shift,
      dfe_loop_restart,
      agc_loop_mode,
      agc_loop_shift,
      agc_loop_restart,
      bw_loop_mode,
      bw_loop_shift,
      bw_loop_restart,
      ofs_loop_mode,
      ofs_loop_shift,
      ofs_loop_restart,
      timing_mode,
      timing_kp_shift,
      timing_ki_shift,
      timing_clear_int,
      timing_cold_start,
      timing_role_master,
      cfg_status,
      cfg_tx_active,
      rx_symbol,
      rx_valid,
      link_ok
    }
)-1:0] control = {
    ec_loop_mode,
    ec_loop_shift,
    ec_loop_restart,
    ffe_loop_mode,
    ffe_loop_shift,
    ffe_loop_restart,
    dfe_loop_mode,
    dfe_loop_shift,
    dfe_loop_restart,
    agc_loop_mode,
    agc_loop_shift,
    agc_loop_restart,
    bw_loop_mode,
    bw_loop_shift,
    bw_loop_restart,
    ofs_loop_mode,
    ofs_loop_shift,
    ofs_loop_restart,
    timing_mode,
    timing_kp_shift,
    timing_ki_shift,
    timing_clear_int,
    timing_cold_start,
    timing_role_master,
    cfg_status,
    cfg_tx_active,
    rx_symbol,
    rx_valid,
    link_ok
  };
  wire data = 1'b0;

  dfy_pnr_sequencer u_dut (.*);

`elsif DFY_GLS_APB_REGS
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire dsp_rst_n;
  wire ec_loop_freeze;
  wire ec_loop_force_valid;
  wire [COEF_IDX_W-1:0] ec_loop_force_index;
  wire [WORD_W-1:0] ec_loop_force_data;
  wire ec_loop_snap_req;
  wire [COEF_IDX_W-1:0] ec_loop_read_index;
  logic [WORD_W-1:0] ec_loop_read_data;
  logic ec_loop_sat_event;
  wire ffe_loop_freeze;
  wire ffe_loop_force_valid;
  wire [COEF_IDX_W-1:0] ffe_loop_force_index;
  wire [WORD_W-1:0] ffe_loop_force_data;
  wire ffe_loop_snap_req;
  wire [COEF_IDX_W-1:0] ffe_loop_read_index;
  logic [WORD_W-1:0] ffe_loop_read_data;
  logic ffe_loop_sat_event;
  wire dfe_loop_freeze;
  wire dfe_loop_force_valid;
  wire [COEF_IDX_W-1:0] dfe_loop_force_index;
  wire [WORD_W-1:0] dfe_loop_force_data;
  wire dfe_loop_snap_req;
  wire [COEF_IDX_W-1:0] dfe_loop_read_index;
  logic [WORD_W-1:0] dfe_loop_read_data;
  logic dfe_loop_sat_event;
  wire agc_loop_freeze;
  wire agc_loop_force_valid;
  wire [COEF_IDX_W-1:0] agc_loop_force_index;
  wire [WORD_W-1:0] agc_loop_force_data;
  wire agc_loop_snap_req;
  wire [COEF_IDX_W-1:0] agc_loop_read_index;
  logic [WORD_W-1:0] agc_loop_read_data;
  logic agc_loop_sat_event;
  wire bw_loop_freeze;
  wire bw_loop_force_valid;
  wire [COEF_IDX_W-1:0] bw_loop_force_index;
  wire [WORD_W-1:0] bw_loop_force_data;
  wire bw_loop_snap_req;
  wire [COEF_IDX_W-1:0] bw_loop_read_index;
  logic [WORD_W-1:0] bw_loop_read_data;
  logic bw_loop_sat_event;
  wire ofs_loop_freeze;
  wire ofs_loop_force_valid;
  wire [COEF_IDX_W-1:0] ofs_loop_force_index;
  wire [WORD_W-1:0] ofs_loop_force_data;
  wire ofs_loop_snap_req;
  wire [COEF_IDX_W-1:0] ofs_loop_read_index;
  logic [WORD_W-1:0] ofs_loop_read_data;
  logic ofs_loop_sat_event;
  wire timing_freeze;
  logic [PI_W-1:0] timing_pi_code;
  logic signed [FREQ_W-1:0] timing_freq;
  logic timing_slip_fwd;
  logic timing_slip_bwd;
  logic timing_sat_event;
  logic timing_role_master;
  wire [$bits(ctrl_t)-1:0] cfg_ctrl;
  wire [$bits(manual_cfg_t)-1:0] cfg_manual;
  wire [$bits(ec_cfg_t)-1:0] cfg_ec;
  wire [$bits(ffe_cfg_t)-1:0] cfg_ffe;
  wire [$bits(dfe_cfg_t)-1:0] cfg_dfe;
  wire [$bits(fe_cfg_t)-1:0] cfg_fe;
  wire [$bits(tr_cfg_t)-1:0] cfg_tr;
  wire [$bits(seq_cfg_t)-1:0] cfg_seq;
  logic [$bits(seq_status_t)-1:0] cfg_status;
  logic cfg_adc_clip;
  logic cfg_tx_illegal;
  logic cfg_large_err;

  task automatic drive_inputs(input bit random);
    {
      paddr,
      psel,
      penable,
      pwrite,
      pwdata,
      ec_loop_read_data,
      ec_loop_sat_event,
      ffe_loop_read_data,
      ffe_loop_sat_event,
      dfe_loop_read_data,
      dfe_loop_sat_event,
      agc_loop_read_data,
      agc_loop_sat_event,
      bw_loop_read_data,
      bw_loop_sat_event,
      ofs_loop_read_data,
      ofs_loop_sat_event,
      timing_pi_code,
      timing_freq,
      timing_slip_fwd,
      timing_slip_bwd,
      timing_sat_event,
      timing_role_master,
      cfg_status,
      cfg_adc_clip,
      cfg_tx_illegal,
      cfg_large_err
    } <= random ? noise() : '0;
  endtask

  wire [$bits(
{
      prdata,
      pready,
      pslverr,
      irq,
      dsp_rst_n,
      ec_loop_freeze,
      ec_loop_force_valid,
      ec_loop_force_index,
      ec_loop_force_data,
      ec_loop_snap_req,
      ec_loop_read_index,
      ffe_loop_freeze,
      ffe_loop_force_valid,
      ffe_loop_force_index,
      ffe_loop_force_data,
      ffe_loop_snap_req,
      ffe_loop_read_index,
      dfe_loop_freeze,
      dfe_loop_force_valid,
      dfe_loop_force_index,
      dfe_loop_force_data,
      dfe_loop_snap_req,
      dfe_loop_read_index,
      agc_loop_freeze,
      agc_loop_force_valid,
      agc_loop_force_index,
      agc_loop_force_data,
      agc_loop_snap_req,
      agc_loop_read_index,
      bw_loop_freeze,
      bw_loop_force_valid,
      bw_loop_force_index,
      bw_loop_force_data,
      bw_loop_snap_req,
      bw_loop_read_index,
      ofs_loop_freeze,
      ofs_loop_force_valid,
      ofs_loop_force_index,
      ofs_loop_force_data,
      ofs_loop_snap_req,
      ofs_loop_read_index,
      timing_freeze,
      cfg_ctrl,
      cfg_manual,
      cfg_ec,
      cfg_ffe,
      cfg_dfe,
      cfg_fe,
      cfg_tr,
      cfg_seq
    }
)-1:0] control = {
    prdata,
    pready,
    pslverr,
    irq,
    dsp_rst_n,
    ec_loop_freeze,
    ec_loop_force_valid,
    ec_loop_force_index,
    ec_loop_force_data,
    ec_loop_snap_req,
    ec_loop_read_index,
    ffe_loop_freeze,
    ffe_loop_force_valid,
    ffe_loop_force_index,
    ffe_loop_force_data,
    ffe_loop_snap_req,
    ffe_loop_read_index,
    dfe_loop_freeze,
    dfe_loop_force_valid,
    dfe_loop_force_index,
    dfe_loop_force_data,
    dfe_loop_snap_req,
    dfe_loop_read_index,
    agc_loop_freeze,
    agc_loop_force_valid,
    agc_loop_force_index,
    agc_loop_force_data,
    agc_loop_snap_req,
    agc_loop_read_index,
    bw_loop_freeze,
    bw_loop_force_valid,
    bw_loop_force_index,
    bw_loop_force_data,
    bw_loop_snap_req,
    bw_loop_read_index,
    ofs_loop_freeze,
    ofs_loop_force_valid,
    ofs_loop_force_index,
    ofs_loop_force_data,
    ofs_loop_snap_req,
    ofs_loop_read_index,
    timing_freeze,
    cfg_ctrl,
    cfg_manual,
    cfg_ec,
    cfg_ffe,
    cfg_dfe,
    cfg_fe,
    cfg_tr,
    cfg_seq
  };
  wire data = 1'b0;

  dfy_pnr_apb_regs u_dut (.*);
`elsif DFY_GLS_TOP
  logic role_master;
  logic [ADC_W-1:0] adc_data;
  wire [PI_W-1:0] pi_code;
  logic [$bits(sym_t)-1:0] tx_symbol;
  wire [$bits(sym_t)-1:0] rx_symbol;
  wire rx_valid;
  wire link_ok;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // APB stays idle here, the register checks below drive it
  task automatic drive_inputs(input bit random);
    role_master = 1'b0;
    adc_data = random ? {$urandom, $urandom} : '0;
    tx_symbol = random ? {$urandom, $urandom} : '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  endtask

  // Every top-level output counts as control
  wire [$bits(
{rx_valid, link_ok, pi_code, rx_symbol, pready, pslverr, irq, prdata}
)-1:0] control = {
    rx_valid, link_ok, pi_code, rx_symbol, pready, pslverr, irq, prdata
  };
  wire data = 1'b0;

  dfy_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .role_master(role_master),
      .adc_data(adc_data),
      .pi_code(pi_code),
      .tx_symbol(tx_symbol),
      .rx_symbol(rx_symbol),
      .rx_valid(rx_valid),
      .link_ok(link_ok),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // The cell models have no delay, so inputs change at the falling edge and outputs are
  // sampled 1 ns after it, never at the rising edge where they would race the flops
  task automatic apb_transfer(input logic [APB_ADDR_W-1:0] address, input logic write,
                              input logic [APB_DATA_W-1:0] write_data,
                              output logic [APB_DATA_W-1:0] read_data, output logic error);
    int waits = 0;
    @(negedge clk);
    paddr = address;
    pwrite = write;
    pwdata = write_data;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1 && waits < 8) begin
      @(negedge clk);
      #1;
      waits++;
    end
    read_data = prdata;
    error = pslverr;
    if (pready !== 1'b1) begin
      $display("gls: no pready at address 0x%03h", address);
      errors++;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] address,
                             input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] read_data;
    logic error;
    apb_transfer(address, 1'b0, '0, read_data, error);
    if (read_data !== expected || error !== 1'b0) begin
      $display("gls: read 0x%03h gave 0x%08h error %b, expected 0x%08h", address, read_data, error,
               expected);
      errors++;
    end
  endtask

  // Reset values from the register map, then a write and readback of IRQ_ENABLE
  task automatic check_registers();
    logic [APB_DATA_W-1:0] unused;
    logic error;
    expect_read(12'h000, 32'hDF5E_0100);
    expect_read(12'h004, 32'h0000_0001);
    expect_read(12'h040, 32'h0000_0002);
    expect_read(12'h048, 32'h0003_4000);
    expect_read(12'h050, 32'h00C0_0200);
    apb_transfer(12'h014, 1'b1, 32'h0000_003F, unused, error);
    expect_read(12'h014, 32'h0000_003F);
  endtask

`endif

  // Flops start at X. Inputs stay at zero through reset, so whatever is known when reset is
  // released came from the reset itself.
  task automatic check_known(input string when, input bit all_outputs);
    if ($isunknown(control)) begin
      $display("gls: control outputs %b %s", control, when);
      errors++;
    end
    if (all_outputs && $isunknown(data)) begin
      $display("gls: data outputs %b %s", data, when);
      errors++;
    end
  endtask

  initial begin
    drive_inputs(1'b0);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_known("at the end of reset", 1'b0);

    rst_n = 1'b1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      drive_inputs(1'b1);
      @(negedge clk);
      if (errors < 10) check_known($sformatf("%0d cycles after reset", cycle + 1), 1'b0);
    end
    drive_inputs(1'b0);
    check_known("at the end of the run", 1'b1);
`ifdef DFY_GLS_TOP
    check_registers();
`endif

    if (errors == 0) $display("gls: PASS");
    else $display("gls: FAIL, %0d errors", errors);
    $finish;
  end

endmodule

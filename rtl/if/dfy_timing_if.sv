// Timing bundle: loop control from the sequencer, slips to the receive path
interface dfy_timing_if;
  import dfy_pkg::*;

  loop_mode_e                mode;
  logic [SHIFT_W-1:0]        kp_shift;
  logic [SHIFT_W-1:0]        ki_shift;
  logic                      clear_int;
  logic                      cold_start;
  logic                      role_master;

  logic                      freeze;

  logic [PI_W-1:0]           pi_code;
  logic signed [FREQ_W-1:0]  freq;
  logic                      search_done;
  logic                      slip_fwd;
  logic                      slip_bwd;
  logic                      sat_event;

  modport tr(
      input mode,
      input kp_shift,
      input ki_shift,
      input clear_int,
      input cold_start,
      input role_master,
      input freeze,
      output pi_code,
      output freq,
      output search_done,
      output slip_fwd,
      output slip_bwd,
      output sat_event
  );
  modport seq(
      output mode,
      output kp_shift,
      output ki_shift,
      output clear_int,
      output cold_start,
      output role_master,
      input search_done,
      input slip_fwd,
      input slip_bwd
  );
  modport regs(
      output freeze,
      input pi_code,
      input freq,
      input slip_fwd,
      input slip_bwd,
      input sat_event,
      input role_master
  );
  modport fe(input role_master, input slip_fwd, input slip_bwd);
  modport ec(input role_master, input slip_fwd, input slip_bwd);
endinterface

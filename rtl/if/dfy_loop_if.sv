// Control bundle of one adaptation loop: mode and step from the sequencer,
// freeze, force, snapshot and readback from the register bank
interface dfy_loop_if;
  import dfy_pkg::*;

  loop_mode_e             mode;
  logic [SHIFT_W-1:0]     shift;
  logic                   restart;

  logic                   freeze;
  logic                   force_valid;
  logic [COEF_IDX_W-1:0]  force_index;
  logic [WORD_W-1:0]      force_data;
  logic                   snap_req;
  logic [COEF_IDX_W-1:0]  read_index;

  logic [WORD_W-1:0]      read_data;
  logic                   sat_event;

  modport seq(output mode, output shift, output restart, input freeze);
  modport regs(
      output freeze,
      output force_valid,
      output force_index,
      output force_data,
      output snap_req,
      output read_index,
      input read_data,
      input sat_event
  );
  modport unit(
      input mode,
      input shift,
      input restart,
      input freeze,
      input force_valid,
      input force_index,
      input force_data,
      input snap_req,
      input read_index,
      output read_data,
      output sat_event
  );
endinterface

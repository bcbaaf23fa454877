// Configuration from the register bank and events back to it
interface dfy_cfg_if;
  import dfy_pkg::*;

  ctrl_t       ctrl;
  manual_cfg_t manual;
  ec_cfg_t     ec;
  ffe_cfg_t    ffe;
  dfe_cfg_t    dfe;
  fe_cfg_t     fe;
  tr_cfg_t     tr;
  seq_cfg_t    seq;

  seq_status_t status;
  logic        tx_active;
  logic        adc_clip;
  logic        tx_illegal;
  logic        large_err;

  modport regs(
      output ctrl,
      output manual,
      output ec,
      output ffe,
      output dfe,
      output fe,
      output tr,
      output seq,
      input status,
      input adc_clip,
      input tx_illegal,
      input large_err
  );
  modport seq_unit(
      input ctrl,
      input manual,
      input seq,
      input ffe,
      output status,
      output tx_active
  );
  modport fe_unit(input fe, input dfe, input ec, output adc_clip);
  modport ec_unit(input ec, input ffe, input tx_active, output tx_illegal);
  modport ffe_unit(input ffe);
  modport dfe_unit(input dfe, output large_err);
  modport tr_unit(input tr, input ffe);
endinterface

// One modport of the configuration bundle on flat ports, for the unit layouts and flat-port proofs
// Each instance uses the flat ports of its own modport only, so the others stay open.
/* verilator lint_off UNUSEDSIGNAL */
module dfy_pnr_cfg_ports
  import dfy_pkg::*;
#(
    parameter string MODPORT
) (
    dfy_cfg_if bus,
    input ctrl_t ctrl_in = ctrl_t'(0),
    input manual_cfg_t manual_in = manual_cfg_t'(0),
    input ec_cfg_t ec_in = ec_cfg_t'(0),
    input ffe_cfg_t ffe_in = ffe_cfg_t'(0),
    input dfe_cfg_t dfe_in = dfe_cfg_t'(0),
    input fe_cfg_t fe_in = fe_cfg_t'(0),
    input tr_cfg_t tr_in = tr_cfg_t'(0),
    input seq_cfg_t seq_in = seq_cfg_t'(0),
    input seq_status_t status_in = seq_status_t'(0),
    input logic tx_active_in = '0,
    input logic adc_clip_in = '0,
    input logic tx_illegal_in = '0,
    input logic large_err_in = '0,
    output ctrl_t ctrl_out,
    output manual_cfg_t manual_out,
    output ec_cfg_t ec_out,
    output ffe_cfg_t ffe_out,
    output dfe_cfg_t dfe_out,
    output fe_cfg_t fe_out,
    output tr_cfg_t tr_out,
    output seq_cfg_t seq_out,
    output seq_status_t status_out,
    output logic tx_active_out,
    output logic adc_clip_out,
    output logic tx_illegal_out,
    output logic large_err_out
);

  if (MODPORT == "regs") begin : g_regs
    assign bus.ctrl = ctrl_in;
    assign bus.manual = manual_in;
    assign bus.ec = ec_in;
    assign bus.ffe = ffe_in;
    assign bus.dfe = dfe_in;
    assign bus.fe = fe_in;
    assign bus.tr = tr_in;
    assign bus.seq = seq_in;
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = ec_cfg_t'(0);
    assign ffe_out = ffe_cfg_t'(0);
    assign dfe_out = dfe_cfg_t'(0);
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = seq_cfg_t'(0);
    assign status_out = bus.status;
    assign tx_active_out = '0;
    assign adc_clip_out = bus.adc_clip;
    assign tx_illegal_out = bus.tx_illegal;
    assign large_err_out = bus.large_err;
  end else if (MODPORT == "seq_unit") begin : g_seq_unit
    assign bus.status = status_in;
    assign bus.tx_active = tx_active_in;
    assign ctrl_out = bus.ctrl;
    assign manual_out = bus.manual;
    assign ec_out = ec_cfg_t'(0);
    assign ffe_out = bus.ffe;
    assign dfe_out = dfe_cfg_t'(0);
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = bus.seq;
    assign status_out = seq_status_t'(0);
    assign tx_active_out = '0;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else if (MODPORT == "fe_unit") begin : g_fe_unit
    assign bus.adc_clip = adc_clip_in;
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = bus.ec;
    assign ffe_out = ffe_cfg_t'(0);
    assign dfe_out = bus.dfe;
    assign fe_out = bus.fe;
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = seq_cfg_t'(0);
    assign status_out = seq_status_t'(0);
    assign tx_active_out = '0;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else if (MODPORT == "ec_unit") begin : g_ec_unit
    assign bus.tx_illegal = tx_illegal_in;
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = bus.ec;
    assign ffe_out = bus.ffe;
    assign dfe_out = dfe_cfg_t'(0);
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = seq_cfg_t'(0);
    assign status_out = seq_status_t'(0);
    assign tx_active_out = bus.tx_active;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else if (MODPORT == "ffe_unit") begin : g_ffe_unit
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = ec_cfg_t'(0);
    assign ffe_out = bus.ffe;
    assign dfe_out = dfe_cfg_t'(0);
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = seq_cfg_t'(0);
    assign status_out = seq_status_t'(0);
    assign tx_active_out = '0;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else if (MODPORT == "dfe_unit") begin : g_dfe_unit
    assign bus.large_err = large_err_in;
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = ec_cfg_t'(0);
    assign ffe_out = ffe_cfg_t'(0);
    assign dfe_out = bus.dfe;
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = tr_cfg_t'(0);
    assign seq_out = seq_cfg_t'(0);
    assign status_out = seq_status_t'(0);
    assign tx_active_out = '0;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else if (MODPORT == "tr_unit") begin : g_tr_unit
    assign ctrl_out = ctrl_t'(0);
    assign manual_out = manual_cfg_t'(0);
    assign ec_out = ec_cfg_t'(0);
    assign ffe_out = bus.ffe;
    assign dfe_out = dfe_cfg_t'(0);
    assign fe_out = fe_cfg_t'(0);
    assign tr_out = bus.tr;
    assign seq_out = seq_cfg_t'(0);
    assign status_out = seq_status_t'(0);
    assign tx_active_out = '0;
    assign adc_clip_out = '0;
    assign tx_illegal_out = '0;
    assign large_err_out = '0;
  end else begin : g_unknown
    $error("dfy_pnr_cfg_ports: no modport %s", MODPORT);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

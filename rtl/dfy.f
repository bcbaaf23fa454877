# Dobsonfly-EQ shipped sources, in compile order
rtl/dfy_pkg.sv
rtl/if/dfy_sample_if.sv
rtl/if/dfy_eq_if.sv
rtl/if/dfy_echo_if.sv
rtl/if/dfy_err_if.sv
rtl/if/dfy_loop_if.sv
rtl/if/dfy_timing_if.sv
rtl/if/dfy_cfg_if.sv
rtl/dfy_loop_step.sv
rtl/dfy_force_clamp.sv
rtl/dfy_fe_accum.sv
rtl/dfy_fe_offset.sv
rtl/dfy_fe_wander.sv
rtl/dfy_fe_agc.sv
rtl/dfy_frontend.sv
rtl/dfy_ec_coef_bank.sv
rtl/dfy_ec_chain.sv
rtl/dfy_ec_mult.sv
rtl/dfy_ec_tail.sv
rtl/dfy_ec_correction.sv
rtl/dfy_echo_canceller.sv
rtl/dfy_ffe_filter.sv
rtl/dfy_ffe_adapt.sv
rtl/dfy_ffe.sv
rtl/dfy_dfe_core.sv
rtl/dfy_dfe_adapt.sv
rtl/dfy_dfe_slicer.sv
rtl/dfy_tr_detector.sv
rtl/dfy_tr_loop_filter.sv
rtl/dfy_tr_search.sv
rtl/dfy_tr_slew.sv
rtl/dfy_timing_recovery.sv
rtl/dfy_seq_activity.sv
rtl/dfy_seq_average.sv
rtl/dfy_seq_estimator.sv
rtl/dfy_seq_gear.sv
rtl/dfy_seq_fsm.sv
rtl/dfy_seq_output.sv
rtl/dfy_sequencer.sv
rtl/dfy_regs_config.sv
rtl/dfy_regs_counters.sv
rtl/dfy_regs_irq.sv
rtl/dfy_regs_coef_window.sv
rtl/dfy_apb_regs.sv
rtl/dfy_top.sv

# Bound checkers and cover modules, compiled after rtl/dfy.f
rtl/chk/dfy_fe_accum_chk.sv
rtl/chk/dfy_fe_wander_chk.sv
rtl/chk/dfy_frontend_chk.sv
rtl/chk/dfy_frontend_bind.sv
rtl/chk/dfy_ffe_chk.sv
rtl/chk/dfy_ffe_bind.sv
rtl/chk/dfy_echo_canceller_chk.sv
rtl/chk/dfy_echo_canceller_bind.sv
rtl/chk/dfy_dfe_slicer_chk.sv
rtl/chk/dfy_dfe_slicer_bind.sv
rtl/chk/dfy_timing_recovery_chk.sv
rtl/chk/dfy_timing_recovery_bind.sv
rtl/chk/dfy_sequencer_chk.sv
rtl/chk/dfy_sequencer_bind.sv
rtl/chk/dfy_apb_regs_chk.sv
rtl/chk/dfy_apb_regs_bind.sv
rtl/chk/dfy_seq_output_formal_chk.sv
rtl/chk/dfy_seq_output_formal_bind.sv
rtl/chk/dfy_tr_slew_formal_chk.sv
rtl/chk/dfy_tr_slew_formal_bind.sv
rtl/chk/dfy_regs_formal_chk.sv
rtl/chk/dfy_regs_formal_bind.sv
rtl/chk/dfy_sequencer_cov.sv
rtl/chk/dfy_sequencer_cov_bind.sv
rtl/chk/dfy_top_cov.sv
rtl/chk/dfy_top_cov_bind.sv
rtl/chk/dfy_apb_regs_cov.sv
rtl/chk/dfy_apb_regs_cov_bind.sv

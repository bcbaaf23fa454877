#!/usr/bin/env bash
# The draws of the mutant table, oldest first; a later draw only adds rows
set -euo pipefail
cd "$(dirname "$0")/../.."
case ${1:-} in

# First draw, 30 rows
1)
python3 dv/mutants/draw.py --seed dobsonfly --count 30 --control-units seq,regs --units "\
ec=test-ec:rtl/dfy_echo_canceller.sv,rtl/dfy_ec_chain.sv,rtl/dfy_ec_coef_bank.sv;\
dfe=test-dfe:rtl/dfy_dfe_core.sv,rtl/dfy_dfe_adapt.sv,rtl/dfy_dfe_slicer.sv;\
tr=test-tr:rtl/dfy_timing_recovery.sv,rtl/dfy_tr_detector.sv,rtl/dfy_tr_loop_filter.sv,rtl/dfy_tr_search.sv,rtl/dfy_tr_slew.sv;\
seq=test-top-cold:rtl/dfy_sequencer.sv,rtl/dfy_seq_activity.sv,rtl/dfy_seq_average.sv,rtl/dfy_seq_estimator.sv,rtl/dfy_seq_gear.sv,rtl/dfy_seq_fsm.sv,rtl/dfy_seq_output.sv;\
regs=test-top-regs:rtl/dfy_apb_regs.sv,rtl/dfy_regs_config.sv,rtl/dfy_regs_counters.sv,rtl/dfy_regs_irq.sv,rtl/dfy_regs_coef_window.sv;\
fe=test-top-echo:rtl/dfy_frontend.sv,rtl/dfy_fe_accum.sv,rtl/dfy_fe_agc.sv,rtl/dfy_fe_offset.sv,rtl/dfy_fe_wander.sv,rtl/dfy_loop_step.sv;\
ffe=test-top-fixed:rtl/dfy_ffe.sv,rtl/dfy_ffe_filter.sv,rtl/dfy_ffe_adapt.sv"
;;

# Second draw, 2 rows for the two that left after the echo canceller and force clamp restructuring.
# The shared force clamp is listed once, under the FFE, because the rows that left were FFE clamp lines.
2)
python3 dv/mutants/draw.py --seed dobsonfly-2 --count 2 --control-units seq,regs --units "\
ec=test-ec:rtl/dfy_echo_canceller.sv,rtl/dfy_ec_chain.sv,rtl/dfy_ec_coef_bank.sv,rtl/dfy_ec_tail.sv,rtl/dfy_ec_correction.sv,rtl/dfy_ec_mult.sv;\
dfe=test-dfe:rtl/dfy_dfe_core.sv,rtl/dfy_dfe_adapt.sv,rtl/dfy_dfe_slicer.sv;\
tr=test-tr:rtl/dfy_timing_recovery.sv,rtl/dfy_tr_detector.sv,rtl/dfy_tr_loop_filter.sv,rtl/dfy_tr_search.sv,rtl/dfy_tr_slew.sv;\
seq=test-top-cold:rtl/dfy_sequencer.sv,rtl/dfy_seq_activity.sv,rtl/dfy_seq_average.sv,rtl/dfy_seq_estimator.sv,rtl/dfy_seq_gear.sv,rtl/dfy_seq_fsm.sv,rtl/dfy_seq_output.sv;\
regs=test-top-regs:rtl/dfy_apb_regs.sv,rtl/dfy_regs_config.sv,rtl/dfy_regs_counters.sv,rtl/dfy_regs_irq.sv,rtl/dfy_regs_coef_window.sv;\
fe=build/tb/steady_short-slave-len07_con4/done:rtl/dfy_frontend.sv,rtl/dfy_fe_accum.sv,rtl/dfy_fe_agc.sv,rtl/dfy_fe_offset.sv,rtl/dfy_fe_wander.sv,rtl/dfy_loop_step.sv;\
ffe=build/tb/steady_short-slave-len07_con4/done:rtl/dfy_ffe.sv,rtl/dfy_ffe_filter.sv,rtl/dfy_ffe_adapt.sv,rtl/dfy_force_clamp.sv"
;;

# Third draw, 2 rows for M06 and M26, whose lines went with the full-duplex timing rules and the shared
# step scaler of the echo canceller
3)
python3 dv/mutants/draw.py --seed dobsonfly-3 --count 2 --control-units seq,regs --units "\
ec=test-ec:rtl/dfy_echo_canceller.sv,rtl/dfy_ec_chain.sv,rtl/dfy_ec_coef_bank.sv,rtl/dfy_ec_tail.sv,rtl/dfy_ec_correction.sv,rtl/dfy_ec_mult.sv;\
dfe=test-dfe:rtl/dfy_dfe_core.sv,rtl/dfy_dfe_adapt.sv,rtl/dfy_dfe_slicer.sv;\
tr=test-tr:rtl/dfy_timing_recovery.sv,rtl/dfy_tr_detector.sv,rtl/dfy_tr_loop_filter.sv,rtl/dfy_tr_search.sv,rtl/dfy_tr_slew.sv;\
seq=test-top-cold:rtl/dfy_sequencer.sv,rtl/dfy_seq_activity.sv,rtl/dfy_seq_average.sv,rtl/dfy_seq_estimator.sv,rtl/dfy_seq_gear.sv,rtl/dfy_seq_fsm.sv,rtl/dfy_seq_output.sv;\
regs=test-top-regs:rtl/dfy_apb_regs.sv,rtl/dfy_regs_config.sv,rtl/dfy_regs_counters.sv,rtl/dfy_regs_irq.sv,rtl/dfy_regs_coef_window.sv;\
fe=build/tb/steady_short-slave-len07_con4/done:rtl/dfy_frontend.sv,rtl/dfy_fe_accum.sv,rtl/dfy_fe_agc.sv,rtl/dfy_fe_offset.sv,rtl/dfy_fe_wander.sv,rtl/dfy_loop_step.sv;\
ffe=build/tb/steady_short-slave-len07_con4/done:rtl/dfy_ffe.sv,rtl/dfy_ffe_filter.sv,rtl/dfy_ffe_adapt.sv,rtl/dfy_force_clamp.sv"
;;

*)
  echo "usage: draw.sh 1|2|3 (each draw runs once and appends its rows)" >&2
  exit 1
;;
esac

# Master echo estimate across slips at 4 taps, taps frozen, tail state off.
# Bounded proof.
[options]
timeout 3600
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D FORMAL dfy_pkg.sv dfy_echo_if.sv dfy_err_if.sv dfy_loop_if.sv dfy_timing_if.sv dfy_cfg_if.sv dfy_loop_step.sv dfy_force_clamp.sv dfy_ec_coef_bank.sv dfy_ec_chain.sv dfy_ec_mult.sv dfy_ec_tail.sv dfy_ec_correction.sv dfy_echo_canceller.sv dfy_ec_slip_formal.sv --top dfy_ec_slip_formal
prep -top dfy_ec_slip_formal
memory_map
opt -fast

[files]
../../../rtl/dfy_pkg.sv
../../../rtl/if/dfy_echo_if.sv
../../../rtl/if/dfy_err_if.sv
../../../rtl/if/dfy_loop_if.sv
../../../rtl/if/dfy_timing_if.sv
../../../rtl/if/dfy_cfg_if.sv
../../../rtl/dfy_loop_step.sv
../../../rtl/dfy_force_clamp.sv
../../../rtl/dfy_ec_coef_bank.sv
../../../rtl/dfy_ec_chain.sv
../../../rtl/dfy_ec_mult.sv
../../../rtl/dfy_ec_tail.sv
../../../rtl/dfy_ec_correction.sv
../../../rtl/dfy_echo_canceller.sv
dfy_ec_slip_formal.sv

# Register bank at full size: forces, unit accesses in soft reset, counters.
# Unbounded proof by k-induction.
[tasks]
prove
cover

[options]
timeout 180
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL dfy_pkg.sv dfy_loop_if.sv dfy_timing_if.sv dfy_cfg_if.sv dfy_regs_config.sv dfy_regs_counters.sv dfy_regs_irq.sv dfy_regs_coef_window.sv dfy_apb_regs.sv dfy_regs_formal.sv --top dfy_regs_formal
prep -top dfy_regs_formal

[files]
../../../rtl/dfy_pkg.sv
../../../rtl/if/dfy_loop_if.sv
../../../rtl/if/dfy_timing_if.sv
../../../rtl/if/dfy_cfg_if.sv
../../../rtl/dfy_regs_config.sv
../../../rtl/dfy_regs_counters.sv
../../../rtl/dfy_regs_irq.sv
../../../rtl/dfy_regs_coef_window.sv
../../../rtl/dfy_apb_regs.sv
dfy_regs_formal.sv

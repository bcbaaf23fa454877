`verilator_config
// The testbench and its model compute in 64-bit integers and reals, with blocking assignments
// in clocked blocks and initialized variables, so width and style rules do not apply here.
lint_off -rule WIDTHEXPAND -file "*dv/ec/*"
lint_off -rule WIDTHTRUNC -file "*dv/ec/*"
lint_off -rule BLKSEQ -file "*dv/ec/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ec/*"
lint_off -rule PROCASSINIT -file "*dv/ec/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/dfy_tb_pkg.sv"
// Coverage counts the RTL only
coverage_off -file "*dv/ec/*"
coverage_off -file "*dv/tb/*"

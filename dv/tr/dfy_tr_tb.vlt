`verilator_config
// The testbench models the channel with real arithmetic, 64-bit cycle counts and
// blocking assignments in clocked processes, so width and style rules do not apply.
lint_off -rule WIDTHEXPAND -file "*dv/tr/*"
lint_off -rule WIDTHTRUNC -file "*dv/tr/*"
lint_off -rule BLKSEQ -file "*dv/tr/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tr/*"
// The unit test compiles the whole package and uses a small part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/dfy_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dfy_pkg.sv"
// Only the interface members that the timing unit reads are driven here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// Coverage counts the RTL only
coverage_off -file "*dv/tr/*"

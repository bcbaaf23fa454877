`verilator_config
// The testbench uses real arithmetic, queues and 64-bit counters freely, and its
// tasks run from plain always blocks, so width and style rules do not apply here.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule IMPLICITSTATIC -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"
lint_off -rule DECLFILENAME -file "*dv/tb/*"
lint_off -rule PROCASSINIT -file "*dv/tb/*"
// Coverage counts the RTL only. The testbench's own line counters cost build and run time for no figure.
coverage_off -file "*dv/tb/*"

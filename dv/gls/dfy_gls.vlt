`verilator_config
// The trace testbench counts in plain always blocks and leaves the line model's echo output
// unused, as the top-level testbench does, so these rules do not apply here.
lint_off -rule BLKSEQ -file "*dv/gls/*"
lint_off -rule PROCASSINIT -file "*dv/gls/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/gls/*"
lint_off -rule WIDTHEXPAND -file "*dv/gls/*"
lint_off -rule WIDTHTRUNC -file "*dv/gls/*"

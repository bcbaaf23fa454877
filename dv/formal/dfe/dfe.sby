# Look-ahead DFE equals direct-form feedback at small widths: 6-bit data,
# 5-bit level, 3 taps. Unbounded proof by k-induction at depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang dfy_pkg.sv dfy_dfe_core.sv dfy_dfe_formal.sv --top dfy_dfe_formal
prep -top dfy_dfe_formal

[files]
../../../rtl/dfy_pkg.sv
../../../rtl/dfy_dfe_core.sv
dfy_dfe_formal.sv

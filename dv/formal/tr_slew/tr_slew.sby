# Slew limiter and slip logic at full size (7-bit code), any target sequence.
# Unbounded proof by k-induction.
[options]
timeout 180
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL dfy_pkg.sv dfy_tr_slew.sv dfy_tr_slew_formal.sv --top dfy_tr_slew_formal
prep -top dfy_tr_slew_formal

[files]
../../../rtl/dfy_pkg.sv
../../../rtl/dfy_tr_slew.sv
dfy_tr_slew_formal.sv

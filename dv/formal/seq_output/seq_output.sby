# Sequencer output buffer against a queue model, full size (depth 4, 28-cycle slip line).
# Unbounded proof by abc pdr.
[tasks]
prove
cover

[options]
timeout 180
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL dfy_pkg.sv dfy_seq_output.sv dfy_seq_output_formal.sv --top dfy_seq_output_formal
prep -top dfy_seq_output_formal

[files]
../../../rtl/dfy_pkg.sv
../../../rtl/dfy_seq_output.sv
dfy_seq_output_formal.sv

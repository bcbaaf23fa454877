`verilator_config
// The coefficient force word is the accumulator sign-extended to 32 bits. The DFE loads its
// 20-bit accumulator from the low bits, so the upper bits carry no information.
lint_off -rule UNUSEDSIGNAL -file "*/dfy_dfe_adapt.sv" -match "*force_data*"

# Technology mapping of the layout flow, run from its canonicalize step
# The flow's own ABC scripts (abc_speed and abc_area) map about 50 % more cells than the default
# ABC script of make synth, on the same RTL and liberty. We map here with the make synth recipe,
# so the flow's later ABC pass finds no generic gates left and the two cell counts agree.
synth -top $::env(DESIGN_NAME) -flatten -noabc
dfflibmap {*}$::lib_args {*}$::lib_dont_use_args
abc {*}$::lib_args {*}$::lib_dont_use_args -D $::env(ABC_CLOCK_PERIOD_IN_PS)
opt_clean -purge

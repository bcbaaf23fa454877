# Timing of the synthesized netlist, setup at the slow corner and hold at the fast corner
set out $env(SYNTH_OUT)
set syn_dir [file dirname [info script]]

define_corners slow fast
read_liberty -corner slow $env(SLOW_LIB)
read_liberty -corner fast $env(FAST_LIB)
read_verilog $out/dfy_top_repaired.v
link_design dfy_top
read_sdc $syn_dir/constraint.sdc

# Constraint check, before the exceptions below leave reset-only endpoints unconstrained
check_setup -verbose

source $syn_dir/reset_paths_off.tcl

# Path reports
report_checks -path_delay max -corner slow -group_path_count 40 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 3 > $out/setup_slow.rpt
report_checks -path_delay min -corner fast -group_path_count 40 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 3 > $out/hold_fast.rpt
report_checks -path_delay max -corner slow -group_path_count 100000 -slack_max 4.0 \
  -format end > $out/setup_endpoints.rpt
report_checks -path_delay min -corner fast -group_path_count 100000 -slack_max 0.0 \
  -format end > $out/hold_endpoints.rpt

# Summary
set summary [open $out/slack.rpt w]
puts $summary [format "setup_slack_slow %.3f" [worst_slack -max -corner slow]]
puts $summary [format "setup_tns_slow %.3f" [total_negative_slack -max -corner slow]]
puts $summary [format "hold_slack_fast %.3f" [worst_slack -min -corner fast]]
puts $summary [format "hold_tns_fast %.3f" [total_negative_slack -min -corner fast]]
close $summary

# Slew, capacitance and fanout repair of the synthesized netlist, as placement will do it.
# ABC treats flop outputs as ideal drivers and leaves them unbuffered, so without this step a
# control flop with thousands of loads dominates every report.
set out $env(SYNTH_OUT)
set lef_dir $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef

read_lef $lef_dir/sg13g2_tech.lef
read_lef $lef_dir/sg13g2_stdcell.lef
define_corners slow fast
read_liberty -corner slow $env(SLOW_LIB)
read_liberty -corner fast $env(FAST_LIB)
read_verilog $out/dfy_top_netlist.v
link_design dfy_top
read_sdc [file dirname [info script]]/constraint.sdc

repair_design -pre_placement -buffer_gain 4.0
write_verilog $out/dfy_top_repaired.v

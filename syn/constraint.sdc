# Dobsonfly-EQ timing constraints, shared by make synth and make pnr

# The PI can shorten one period by one step, so the clock is T x 127/128
set clock_period 14.88
set clock_port clk

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.3 [get_clocks clk]

# Port delays of the chip-level top, from the ideal clock edge
set chip_delay_max 4.0
set chip_delay_min 0.5
set input_delay_max $chip_delay_max
set input_delay_min $chip_delay_min
set output_delay_max $chip_delay_max
set output_delay_min $chip_delay_min

# Unit layouts
# A port of a dfy_pnr_ wrapper that is not a chip port is a net to a neighbouring unit on the same
# clock tree. Its flops see the tree's insertion delay just as this unit's own flops do, so we move
# the launch of every such input and the capture of every such output by that delay. A virtual
# clock latency would do the same, but OpenROAD drops it once the clock is propagated.
# A tree's insertion delay at the fast corner is about half of that at the slow corner, so one figure
# cannot serve both. The maximum delays, whose setup checks bind at the slow corner, take the slow
# figure, and the minimum delays, whose hold checks bind at the fast corner, take the fast one. Each
# figure sits in the middle of the units' trees at its corner.
# The margin is the part of the 0.5 ns minimum delay above a flop's fastest clock-to-output. The
# sign-off fails a unit whose own mean insertion delay at a corner is further than that from the
# corner's figure.
set unit_insertion_delay_slow 0.65
set unit_insertion_delay_fast 0.35
set unit_insertion_margin 0.3
if {[string match dfy_pnr_* [current_design]]} {
  set input_delay_max [expr {$input_delay_max + $unit_insertion_delay_slow}]
  set input_delay_min [expr {$input_delay_min + $unit_insertion_delay_fast}]
  set output_delay_max [expr {$output_delay_max - $unit_insertion_delay_slow}]
  set output_delay_min [expr {$output_delay_min - $unit_insertion_delay_fast}]
}

set input_ports [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max $input_delay_max $input_ports
set_input_delay -clock clk -min $input_delay_min $input_ports
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Chip ports inside a unit wrapper
# These are launched or captured outside the block from the ideal edge, so they keep the top's
# delays. The wrappers of the register bank and the timing recovery take the chip's rst_n, the
# others the soft reset. timing_pi_code also feeds the register bank, so its minimum delay stays
# the unit's, which is the stricter of the two.
if {[string match dfy_pnr_* [current_design]]} {
  set chip_inputs [get_ports -quiet {adc_data* tx_symbol* role_master paddr* psel penable pwrite pwdata*}]
  if {[current_design] in {dfy_pnr_apb_regs dfy_pnr_timing_recovery}} {
    set chip_inputs [concat $chip_inputs [get_ports rst_n]]
  }
  set chip_outputs [get_ports -quiet {rx_symbol* rx_valid link_ok prdata* pready pslverr irq}]
  set chip_shared_outputs [get_ports -quiet {timing_pi_code*}]
  if {[llength $chip_inputs] > 0} {
    set_input_delay -clock clk -max $chip_delay_max $chip_inputs
    set_input_delay -clock clk -min $chip_delay_min $chip_inputs
  }
  if {[llength $chip_outputs] > 0} {
    set_output_delay -clock clk -max $chip_delay_max $chip_outputs
    set_output_delay -clock clk -min $chip_delay_min $chip_outputs
  }
  if {[llength $chip_shared_outputs] > 0} {
    set_output_delay -clock clk -max $chip_delay_max $chip_shared_outputs
  }
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 [all_outputs]

# Reset exclusion before placement
# Both resets are synchronous and reach every flop of the die. Their buffer trees and wires exist
# only after placement, so we drop their paths until then and the layout restores them before
# placement. The DSP reset net loses its name in synthesis, so its soft-reset flop is named
# instead, which also drops that flop's two short APB paths (access error and readback). A unit
# wrapper brings the DSP reset in on a port of its own.
set ::dfy_reset_sources [concat [get_ports rst_n] [get_ports -quiet dsp_rst_n] \
  [get_cells -quiet *soft_reset*]]
set_false_path -from $::dfy_reset_sources

# Dobsonfly-EQ timing constraints, shared by make synth and make pnr

# The PI can shorten one period by one step, so the clock is T x 127/128
set clock_period 14.88
set clock_port clk

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.3 [get_clocks clk]

set input_ports [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max 4.0 $input_ports
set_input_delay -clock clk -min 0.5 $input_ports
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 [all_outputs]

# Receiver timing constraints

# Define the clock
set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]

# Budget the ports.
# The neighbouring SoC blocks are registered on the same clock but take part of the cycle
# for their own logic and wiring, so 30 % of the period is reserved outside on every port.
# For hold, an input is assumed to change no sooner than 10 % of the period after the edge,
# and a capturing flop outside is assumed to need no hold margin from this block.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.1 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]

# Set port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

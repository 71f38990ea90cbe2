# 81.84 MHz system clock
set period 12.219
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Ports are budgeted as registered at both ends of the integration: 30% of the
# period outside at the late corner, 0.5 ns of hold margin at the early one.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.30 * $period}] $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $period}] [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# port electrical environment
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]

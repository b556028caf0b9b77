# CLOCK
# The flow reads the period for its mapping target from the clk_period line.
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The replicas, the sink and the APB master launch and capture through registers of
# their own on the same edge. A fifth of the period is left to them and to the wires
# outside the block. The minimum delays stand for a fast clock-to-output on the input
# side and a receiving register's hold time on the output side.
set input_delay_max  [expr {0.2 * $clk_period}]
set input_delay_min  0.2
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min -0.2

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# EXCEPTIONS
# rst_ni is asserted asynchronously and released through the two-flop reset
# synchronizer, so no path from the port has a clock relation to check.
set_false_path -from [get_ports rst_ni]

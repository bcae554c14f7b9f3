# CLOCK
set clock_period 15.6
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# Every partner (cluster links, I/O masters, memory controller, APB) is a register of the same clock
# and may spend up to 30 % of the period on its side of a port. The minimum delays are a partner
# flop's clock-to-output time (0.10 ns) and hold time (0.15 ns) at the fast corner.
set input_max  [expr {0.30 * $clock_period}]
set input_min  0.10
set output_max [expr {0.30 * $clock_period}]
set output_min -0.15

# INPUTS, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# OUTPUTS
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 0.010 [all_outputs]

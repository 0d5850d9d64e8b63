# Timing constraints of both variants, full and reduced builds
set clock_period 10.4
set io_max [expr {0.30 * $clock_period}]
set io_min 0.2

create_clock -name clk -period $clock_period [get_ports i_clk]
# Hold keeps the full 0.25 ns as the sign-off margin for on-chip variation
# between launch and capture branches of the clock tree (18 to 21 levels,
# thousands of clock gates, about 1.2 ns deep at the fast corner). No derate
# is set, so this figure is the only hold margin that sign-off applies.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.25 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset port drives thousands of registers directly, and its buffer tree
# is built only in the layout. The block gets half a cycle for that tree.
set_input_delay -clock clk -max [expr {0.50 * $clock_period}] [get_ports i_rst_n]
set_input_delay -clock clk -min $io_min [get_ports i_rst_n]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

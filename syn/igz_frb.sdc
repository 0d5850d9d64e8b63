# Timing constraints of both variants, full and reduced builds
set clock_period 10.4
set io_max [expr {0.30 * $clock_period}]
set io_min 0.2

create_clock -name clk -period $clock_period [get_ports i_clk]
# Hold takes no jitter term; the layout adds its own hold margin.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset leaves its pad flop tree unbuffered until placement, so it gets half a cycle.
set_input_delay -clock clk -max [expr {0.50 * $clock_period}] [get_ports i_rst_n]
set_input_delay -clock clk -min $io_min [get_ports i_rst_n]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

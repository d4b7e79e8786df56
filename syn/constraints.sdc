# asap7 libraries are in picoseconds
set clk_period 2500

set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.02 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.02 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

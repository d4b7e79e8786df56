# asap7 libraries are in picoseconds
set clk_period 2500

set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.02 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.02 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# The flops of the neighbouring units sit on the same clock tree as this block, so after clock
# tree synthesis syn/cts_repair.tcl reads this file again with lds_port_reference set to a clock
# pin and lds_port_offset to the delay from it to the earliest flop of the run, flops inside
# routed blocks included, and every port delay is taken from that time. A minimum input delay
# taken from the ideal edge would sit below the tree latency and ask for a hold buffer on every
# input bit.
set port_reference {}
set port_offset 0
if { [info exists ::lds_port_reference] } {
  set port_reference [list -reference_pin $::lds_port_reference]
  set port_offset $::lds_port_offset
}

# data, apb and reset inputs
# The reset is released by a synchronizer flop on the same clock, so rst_n takes the budget of a
# data input and its release is timed by the recovery and removal checks.
set_input_delay -clock clk {*}$port_reference -max [expr {$input_max + $port_offset}] \
  [all_inputs -no_clocks]
set_input_delay -clock clk {*}$port_reference -min [expr {$input_min + $port_offset}] \
  [all_inputs -no_clocks]

# data, apb and irq outputs
# irq is a level sampled by an interrupt controller on the same clock.
set_output_delay -clock clk {*}$port_reference -max [expr {$output_max - $port_offset}] \
  [all_outputs]
set_output_delay -clock clk {*}$port_reference -min [expr {$output_min - $port_offset}] \
  [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

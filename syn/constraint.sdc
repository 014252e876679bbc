current_design $::env(DESIGN_NAME)

# 384 MHz core clock, in picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports clk]

# Neighbours register both sides of every port. Their logic takes a fifth of
# the period, their fastest output changes a twentieth after the edge, and
# their flops need a hundredth of hold.
set io_max [expr {$clk_period * 0.2}]
set input_min [expr {$clk_period * 0.05}]
set output_min [expr {-$clk_period * 0.01}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Times in ps, the unit of the ASAP7 libraries
set clk_period 2083
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

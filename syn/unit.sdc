# Times in ps, the unit of the ASAP7 libraries
set clk_period 2083
set io_delay [expr {0.3 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# rst_n leaves the top-level reset synchronizer and its release is timed there.
# The net is not buffered before placement, so timing it here would only show a
# fan-out of several thousand flops.
set_false_path -from [get_ports rst_n]

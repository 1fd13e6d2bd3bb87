# One clock at 400 MHz; ports are budgeted at 40 percent of the period each way
set clock_period 2500
set io_max [expr {$clock_period * 0.4}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is synchronized inside the block, so its port is asynchronous
set_false_path -from [get_ports rst_ni]

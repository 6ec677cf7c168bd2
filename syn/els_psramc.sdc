# One clock for core, AXI, APB and the PHY interface, 333 MHz
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Ports are timed against the same clock with a third of the period outside the block
set io_max [expr {$clk_period / 3.0}]
set io_min 50
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Reset asserts asynchronously and its release is synchronized inside
set_false_path -from [get_ports rst_n]
# pwr_req is synchronized inside
set_false_path -from [get_ports pwr_req]

# One clock for core, AXI, APB and the PHY interface, 333 MHz
set clk_period 3000

# A buffer unit synthesized alone has the gated clock as a port of its own.
# It is the same clock, so both ports carry one clock.
set clk_ports [get_ports clk]
set gated_port [get_ports -quiet gclk]
if {[llength $gated_port] > 0} {
  set clk_ports [concat $clk_ports $gated_port]
}
create_clock -name clk -period $clk_period $clk_ports

# Jitter and margin count on setup. Hold compares one edge with itself, so
# its margin covers skew estimate error only.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are timed against the same clock with a third of the period outside the block
set io_max [expr {$clk_period / 3.0}]
set io_min 50
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Reset asserts asynchronously and its release is synchronized inside, so
# only data pins are timed from it. pwr_req is synchronized inside.
foreach name {rst_n pwr_req} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}

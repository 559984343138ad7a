# Reset port delays, same budget as the other inputs
set period [get_property [get_clocks clk] period]
set reset [get_ports rst]
set_input_delay -max [expr {$period / 3}] -clock clk $reset
set_input_delay -min 0 -clock clk $reset

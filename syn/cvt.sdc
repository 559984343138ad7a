# Cavite-ISL timing constraints, times in picoseconds

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port is registered at the block boundary inside one cycle, so we
# budget a third of the period outside the block on each side.
set port_budget [expr {$clock_period / 3}]
set inputs [delete_from_list [all_inputs] [get_ports {clk pps_async}]]
set_input_delay -max $port_budget -clock clk $inputs
set_input_delay -min 0 -clock clk $inputs
set_output_delay -max $port_budget -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The 1PPS input is asynchronous and enters through the synchronizer
set_false_path -from [get_ports pps_async]

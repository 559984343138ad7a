# Cavite-ISL timing constraints, times in picoseconds

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port is registered at the block boundary inside one cycle, so we
# budget a third of the period outside the block on each side. The minimum
# delays are zero, which leaves the hold check to the registers at the ports.
# The same file constrains cvt_top and each unit taken alone as its own top.
set port_budget [expr {$clock_period / 3}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_budget -clock clk $inputs
set_input_delay -min 0 -clock clk $inputs
set_output_delay -max $port_budget -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The 1PPS input is asynchronous and enters through a synchronizer, so no
# path from it has a cycle to meet. Its delays above only keep every port
# constrained.
set pps [get_ports -quiet pps_async]
if {[llength $pps] > 0} {
    set_false_path -from $pps
}

# Timing of the whole small build from the routed units and the logic between them
# Each unit comes as its routed netlist with its extracted parasitics, and the
# logic of cvt_top and cvt_rx_port outside the units as a synthesized netlist.
# Nothing at the top is placed or routed. Every net that reaches a unit gets
# UNIT_WIRE_LOAD of wire, as it runs between units, and every other net of the
# top, between the cells of that logic, gets GLUE_WIRE_LOAD. The clock is
# ideal up to each unit's clock pin and the registers of the top, as a tree
# balanced at those pins would make it.
source [file join [file dirname [info script]] timing_report.tcl]

read_design
set report [open $::env(REPORT) w]
set unit_instances [read_unit_parasitics $report]

# Wire loads of the top nets, the clock net left ideal
lassign [split_top_nets $report $unit_instances {clk}] unit_nets glue_nets
set_load $::env(UNIT_WIRE_LOAD) $unit_nets
set_load $::env(GLUE_WIRE_LOAD) $glue_nets
set top_nets [concat $unit_nets $glue_nets]
report_worst_paths $report $top_nets

# The worst paths through the top, for the log
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner {WC BC} {
    report_checks -path_delay max -corner $corner -from $launch -to $capture -through $top_nets -group_path_count 3 -fields {fanout cap slew}
    report_checks -path_delay min -corner $corner -from $launch -to $capture -through $top_nets -group_path_count 3
}

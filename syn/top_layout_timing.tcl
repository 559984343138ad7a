# Timing of the laid-out small build, across the hierarchy at both corners
# The top comes as its routed netlist with its own extracted parasitics, and
# each unit as its routed netlist with its parasitics read under its instance,
# so the clock is propagated from the chip pin through the top's tree and on
# through each unit's own.
source [file join [file dirname [info script]] timing_report.tcl]

read_design
set report [open $::env(REPORT) w]

# Parasitics of the top, then of each unit under its instance
foreach corner {WC BC} {
    read_spef -corner $corner $::env(TOP_SPEF)
}
set unit_instances [read_unit_parasitics $report]

lassign [split_top_nets $report $unit_instances {}] unit_nets glue_nets
set top_nets [concat $unit_nets $glue_nets]
report_worst_paths $report $top_nets

# Worst paths for the log, with the clock arrivals at each end
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner {WC BC} {
    report_checks -path_delay max -corner $corner -group_path_count 3 -fields {fanout cap slew}
    report_checks -path_delay max -corner $corner -from $launch -to $capture -through $top_nets \
        -group_path_count 3 -fields {fanout cap slew} -format full_clock_expanded
    report_checks -path_delay min -corner $corner -group_path_count 3 -format full_clock_expanded
    report_checks -path_delay min -corner $corner -from $launch -to $capture -through $top_nets \
        -group_path_count 3 -format full_clock_expanded
}
report_tns -max
report_tns -min

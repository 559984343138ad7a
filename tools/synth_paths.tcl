# Synthesis with a report of the worst paths by endpoint group
# Words: output folder, number of ports, number of lanes, then the liberty files
# Threads from JOBS in the environment, 4 when unset, and endpoints from
# PATHS, 400 when unset
set out [lindex $argv 0]
set ports [lindex $argv 1]
set lanes [lindex $argv 2]
set libs [lrange $argv 3 end]

set_thread_count [expr {[info exists ::env(JOBS)] ? $::env(JOBS) : 4}]
read_liberty $libs
set sources {}
set list [open rtl/cvt.f]
foreach line [split [read $list] "\n"] {
    if {[string match "*.v" $line]} { lappend sources $line }
}
close $list
read_rtl -top cvt_top -include rtl/include -parameter NUM_PORTS=$ports -parameter NUM_LANES=$lanes {*}$sources
# Same rules as make synth, so that the run gives its netlist and figures
set_design_rules -same_polarity
read_sdc syn/cvt.sdc
synthesize -effort medium
write_verilog $out/cvt_top.v
report_estimate -path_count 4 > $out/estimate.txt
set endpoints [expr {[info exists ::env(PATHS)] ? $::env(PATHS) : 400}]
report_checks -group_path_count $endpoints -format end -slack_max 100 > $out/violations.txt
report_worst_slack -max

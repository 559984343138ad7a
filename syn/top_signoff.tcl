# Sign-off figures of the top, then whether every unit is on the supply nets
source [file join [file dirname [info script]] signoff.tcl]

set supply [open $::env(REPORTS_DIR)/supply.txt w]
foreach net {VDD VSS} {
    if {[catch {check_power_grid -net $net} message]} {
        puts $supply "supply_$net open"
    } else {
        puts $supply "supply_$net connected"
    }
}
close $supply

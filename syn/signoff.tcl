# Worst paths at each corner, routed nets and timed ports, after extraction
set summary [open $::env(REPORTS_DIR)/signoff.txt w]

foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        set path [find_timing_paths -path_delay $delay -corner $corner]
        set from [get_full_name [get_property $path startpoint]]
        set to [get_full_name [get_property $path endpoint]]
        puts $summary "${check}_$corner [format %.1f [get_property $path slack]] $from $to"
    }
}

# A signal net with two or more pins and no wire was left unrouted
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $summary "nets $nets"
puts $summary "unrouted $unrouted"

# Ports without a timed minimum and maximum path, so without both delays.
# Ports that reach nothing and outputs tied to a constant have no path to time,
# the clock is the reference, and pps_async is cut as asynchronous.
set untimed {}
foreach port [get_ports *] {
    set name [get_full_name $port]
    if {$name in {clk pps_async}} {
        continue
    }
    set pins [get_pins -quiet -of_objects [get_nets -quiet -of_objects $port]]
    if {[llength $pins] == 0} {
        continue
    }
    set where -from
    if {[get_property $port direction] ne "input"} {
        set where -to
        if {[string match "TIE*" [get_property [get_cells -of_objects [lindex $pins 0]] ref_name]]} {
            continue
        }
    }
    foreach delay {min max} {
        if {[llength [find_timing_paths $where $port -path_delay $delay]] == 0} {
            lappend untimed "$name $delay"
        }
    }
}
puts $summary "untimed [llength $untimed]"
close $summary

set listing [open $::env(REPORTS_DIR)/untimed_ports.txt w]
puts $listing [join $untimed "\n"]
close $listing

# Worst paths at each corner and unrouted nets, after extraction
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
close $summary

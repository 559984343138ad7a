# Time that each port of a synthesized unit needs inside the unit, at the slow corner
# The unit is timed alone with zero port delays and no uncertainty, so the
# time of an input is its latest arrival at a register plus setup, that of an
# output its latest arrival from a register, and a path from an input to an
# output is a feedthrough. The netlist has no wires yet, so the figures rank
# the ports rather than measure them.
foreach library $::env(LIB_FILES) {
    read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

set period 1666
create_clock -name clk -period $period [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]

# Worst time from one group of pins to another, or nothing without a path
proc worst {from to} {
    set path [find_timing_paths -from $from -to $to -path_delay max]
    if {[llength $path] == 0} {
        return {}
    }
    return [expr {$::period - [get_property $path slack]}]
}

# Worst time of each port bit, then of each port by its name without the bit
set registers [all_registers -data_pins]
set launch [all_registers -clock_pins]
set outputs [all_outputs]
array set need {}
array set feeding {}
foreach port [get_ports *] {
    set name [get_full_name $port]
    if {$name in {clk pps_async}} {
        continue
    }
    regsub {\[[0-9]+\]$} $name {} base
    set direction [get_property $port direction]
    if {$direction eq "input"} {
        set time [worst $port $registers]
        set feed [worst $port $outputs]
        if {$feed ne {}} {
            lappend feeding($base) $port
        }
    } else {
        set time [worst $launch $port]
    }
    if {$time eq {}} {
        set time none
    }
    if {![info exists need($base)] || ($time ne "none" && ($need($base) eq "none" || $time > $need($base)))} {
        set need($base) $time
    }
    set kind($base) $direction
}

# Feedthroughs by the pair of ports, worst over their bits
array set through {}
foreach base [array names feeding] {
    foreach port [get_ports *] {
        if {[get_property $port direction] eq "input"} {
            continue
        }
        regsub {\[[0-9]+\]$} [get_full_name $port] {} target
        set time [worst $feeding($base) $port]
        if {$time ne {} && (![info exists through($base,$target)] || $time > $through($base,$target))} {
            set through($base,$target) $time
        }
    }
}

set listing [open $::env(OUT_FILE) w]
foreach base [lsort [array names need]] {
    set time $need($base)
    if {$time ne "none"} {
        set time [format %.0f $time]
    }
    puts $listing "$::env(TOP) $base $kind($base) $time"
}
foreach pair [lsort [array names through]] {
    lassign [split $pair ,] from to
    puts $listing "$::env(TOP) $from feedthrough [format %.0f $through($pair)] $to"
}
close $listing

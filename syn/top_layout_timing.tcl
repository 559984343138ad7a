# Timing of the laid-out small build, across the hierarchy at both corners
# The top comes as its routed netlist with its own extracted parasitics, and
# each unit as its routed netlist with its parasitics read under its instance,
# so the clock is propagated from the chip pin through the top's tree and on
# through each unit's own.
define_corners WC BC
foreach library $::env(WC_LIB_FILES) {
    read_liberty -corner WC $library
}
foreach library $::env(BC_LIB_FILES) {
    read_liberty -corner BC $library
}

read_verilog $::env(TOP_NETLIST)
foreach {instance netlist parasitics} $::env(UNIT_FILES) {
    read_verilog $netlist
}
link_design cvt_top
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

set report [open $::env(REPORT) w]

# Parasitics of the top, then of each unit under its instance
foreach corner {WC BC} {
    read_spef -corner $corner $::env(TOP_SPEF)
}
set units 0
set unit_instances {}
foreach {instance netlist parasitics} $::env(UNIT_FILES) {
    if {[llength [get_cells -quiet $instance]] != 1} {
        error "no instance $instance"
    }
    foreach corner {WC BC} {
        read_spef -corner $corner -path $instance $parasitics
    }
    lappend unit_instances $instance
    incr units
}
puts $report "units $units"

# Nets of the top, those that reach a unit and the others
set unit_nets {}
set glue_nets {}
foreach net [get_nets *] {
    set name [get_full_name $net]
    if {[string first / $name] >= 0} {
        continue
    }
    set reaches_unit 0
    foreach pin [get_pins -quiet -of_objects $net] {
        if {[get_full_name [get_cells -of_objects $pin]] in $unit_instances} {
            set reaches_unit 1
            break
        }
    }
    if {$reaches_unit} {
        lappend unit_nets $net
    } else {
        lappend glue_nets $net
    }
}
set top_nets [concat $unit_nets $glue_nets]
puts $report "unit_nets [llength $unit_nets]"
puts $report "glue_nets [llength $glue_nets]"

proc worst_path {key corner delay args} {
    set path [find_timing_paths -path_delay $delay -corner $corner {*}$args]
    if {[llength $path] == 0} {
        puts $::report "$key none"
        return
    }
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts $::report "$key [format %.1f [get_property $path slack]] $from $to"
}

# Every path, register to register through a net of the top, and the chip pins
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner {WC BC} {
    foreach {check delay} {setup max hold min} {
        worst_path ${check}_$corner $corner $delay
        worst_path cross_${check}_$corner $corner $delay -from $launch -to $capture -through $top_nets
        worst_path pins_${check}_$corner $corner $delay -from [all_inputs]
        worst_path pins_out_${check}_$corner $corner $delay -to [all_outputs]
    }
}
close $report

# Worst paths for the log, with the clock arrivals at each end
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

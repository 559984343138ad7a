# Timing across the hierarchy, shared by the runs with and without a top layout

# Libraries of both corners, the top and unit netlists, and the constraints
proc read_design {} {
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
}

# Parasitics of each routed unit under its instance, which are returned
proc read_unit_parasitics {report} {
    set unit_instances {}
    foreach {instance netlist parasitics} $::env(UNIT_FILES) {
        if {[llength [get_cells -quiet $instance]] != 1} {
            error "no instance $instance"
        }
        foreach corner {WC BC} {
            read_spef -corner $corner -path $instance $parasitics
        }
        lappend unit_instances $instance
    }
    puts $report "units [llength $unit_instances]"
    return $unit_instances
}

# Nets of the top, those that reach a unit and the others. Nets inside a unit
# and those named in skip are left out of both lists.
proc split_top_nets {report unit_instances skip} {
    set unit_nets {}
    set glue_nets {}
    foreach net [get_nets *] {
        set name [get_full_name $net]
        if {[string first / $name] >= 0 || $name in $skip} {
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
    puts $report "unit_nets [llength $unit_nets]"
    puts $report "glue_nets [llength $glue_nets]"
    return [list $unit_nets $glue_nets]
}

proc worst_path {report key corner delay args} {
    set path [find_timing_paths -path_delay $delay -corner $corner {*}$args]
    if {[llength $path] == 0} {
        puts $report "$key none"
        return
    }
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts $report "$key [format %.1f [get_property $path slack]] $from $to"
}

# Worst paths of the whole design, register to register through a net of the
# top (the paths between units and through the logic of the top), and those
# of the chip pins. The report is closed after them.
proc report_worst_paths {report top_nets} {
    set launch [all_registers -clock_pins]
    set capture [all_registers -data_pins]
    foreach corner {WC BC} {
        foreach {check delay} {setup max hold min} {
            worst_path $report ${check}_$corner $corner $delay
            worst_path $report cross_${check}_$corner $corner $delay -from $launch -to $capture -through $top_nets
            worst_path $report pins_${check}_$corner $corner $delay -from [all_inputs]
            worst_path $report pins_out_${check}_$corner $corner $delay -to [all_outputs]
        }
    }
    close $report
}

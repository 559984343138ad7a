# Timing of the whole small build from the routed units and the logic between them
# Each unit comes as its routed netlist with its extracted parasitics, and the
# logic of cvt_top and cvt_rx_port outside the units as a synthesized netlist.
# Nothing at the top is placed or routed. Every net that reaches a unit gets
# UNIT_WIRE_LOAD of wire, as it runs between units, and every other net of the
# top, between the cells of that logic, gets GLUE_WIRE_LOAD. The clock is
# ideal up to each unit's clock pin and the registers of the top, as a tree
# balanced at those pins would make it.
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

# Parasitics of each routed unit under its instance
set units 0
foreach {instance netlist parasitics} $::env(UNIT_FILES) {
    if {[llength [get_cells -quiet $instance]] != 1} {
        error "no instance $instance"
    }
    foreach corner {WC BC} {
        read_spef -corner $corner -path $instance $parasitics
    }
    incr units
}
puts $report "units $units"

# Nets of the top, those that reach a unit and those between top-level cells
set unit_instances {}
foreach {instance netlist parasitics} $::env(UNIT_FILES) {
    lappend unit_instances $instance
}
set unit_nets {}
set glue_nets {}
foreach net [get_nets *] {
    set name [get_full_name $net]
    if {[string first / $name] >= 0 || $name eq "clk"} {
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
set_load $::env(UNIT_WIRE_LOAD) $unit_nets
set_load $::env(GLUE_WIRE_LOAD) $glue_nets
set top_nets [concat $unit_nets $glue_nets]
puts $report "unit_nets [llength $unit_nets]"
puts $report "glue_nets [llength $glue_nets]"

# Worst paths of the whole design, and of those that run through a net of the top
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

# Register to register through the top, which covers the paths between units
# and those through the logic of the top, then the paths of the chip pins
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

# The worst paths through the top, for the log
foreach corner {WC BC} {
    report_checks -path_delay max -corner $corner -from $launch -to $capture -through $top_nets -group_path_count 3 -fields {fanout cap slew}
    report_checks -path_delay min -corner $corner -from $launch -to $capture -through $top_nets -group_path_count 3
}

# Block views of one routed unit: its outline and pins, and a timing model for each corner
define_corners WC BC
foreach library $::env(WC_LIB_FILES) {
    read_liberty -corner WC $library
}
foreach library $::env(BC_LIB_FILES) {
    read_liberty -corner BC $library
}
read_db $::env(UNIT_DB)
read_sdc $::env(SDC_FILE)
foreach corner {WC BC} {
    read_spef -corner $corner $::env(UNIT_SPEF)
}
set_propagated_clock [all_clocks]

# The model carries the unit's own clock tree as its clock pin's insertion
# delay, so the clock's source latency must stay out of it.
set_clock_latency -source 0 [all_clocks]

set unit $::env(UNIT)
foreach corner {WC BC} {
    write_timing_model -corner $corner -library_name ${unit}_$corner -cell_name $unit \
        $::env(OUT_DIR)/${unit}_$corner.lib
}
write_abstract_lef -bloat_occupied_layers $::env(OUT_DIR)/$unit.lef

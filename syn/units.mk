# Units laid out each as its own top, the decoder first because it takes longest

PNR_UNITS := cvt_dec cvt_regs cvt_tbase cvt_txq cvt_enc cvt_mod cvt_rxfe cvt_cfc cvt_ffc cvt_tim \
	cvt_fsync cvt_demap

# Parameters that a unit takes from the build
PNR_PARAMS_cvt_regs = NUM_PORTS=$(NUM_PORTS) NUM_LANES=$(NUM_LANES)
PNR_PARAMS_cvt_tbase = NUM_PORTS=$(NUM_PORTS)
PNR_PARAMS_cvt_txq = NUM_PORTS=$(NUM_PORTS)
PNR_PARAMS_cvt_dec = NUM_PORTS=$(NUM_PORTS) NUM_LANES=$(NUM_LANES)

# Parts of a unit that are proved equal to their RTL apart, each as its own top,
# with the rest of the unit proved around them. A part keeps its module and ports
# in the synthesized netlist and is built with its default parameters, which
# must be those of its one instance.
PNR_PARTS_cvt_cfc = cvt_cfc_power cvt_cfc_corr cvt_cfc_atan
PNR_PARTS_cvt_fsync = cvt_fsync_level

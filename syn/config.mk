# Layout of one Cavite-ISL unit on ASAP7; UNIT names the module, for example cvt_enc

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(SYN_DIR)cvt.sdc)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Timing repair
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 10

# Hooks
export POST_CTS_TCL = $(abspath $(SYN_DIR)hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)signoff.tcl)

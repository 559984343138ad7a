# Units laid out each as its own top, the decoder first because it takes longest

PNR_UNITS := cvt_dec cvt_regs cvt_tbase cvt_txq cvt_enc cvt_mod cvt_rxfe cvt_cfc cvt_ffc cvt_tim \
	cvt_fsync cvt_demap

# Parameters of each unit's instance in cvt_top. The time base takes the input
# register depth of cvt_defs.vh, as cvt_top gives it.
CVT_INPUT_DELAY := $(shell sed -n 's/^`define CVT_INPUT_DELAY  *\([0-9][0-9]*\).*/\1/p' rtl/include/cvt_defs.vh)
PNR_PARAMS_cvt_regs = NUM_PORTS=$(NUM_PORTS) NUM_LANES=$(NUM_LANES)
PNR_PARAMS_cvt_tbase = NUM_PORTS=$(NUM_PORTS) STROBE_DELAY=$(CVT_INPUT_DELAY)
PNR_PARAMS_cvt_txq = NUM_PORTS=$(NUM_PORTS)
PNR_PARAMS_cvt_dec = NUM_PORTS=$(NUM_PORTS) NUM_LANES=$(NUM_LANES)

# Parts of a unit that are proved equal to their RTL apart, each as its own top,
# with the rest of the unit proved around them. A part keeps its module and ports
# in the synthesized netlist and is built with its default parameters, which
# must be those of its one instance.
PNR_PARTS_cvt_cfc = cvt_cfc_power cvt_cfc_corr cvt_cfc_atan
PNR_PARTS_cvt_fsync = cvt_fsync_level

# Each unit's layout parameters against its instances in the elaborated cvt_top
.PHONY: check-params
check-params:
	$(PYTHON) syn/check_params.py --top-params NUM_PORTS=$(NUM_PORTS) NUM_LANES=$(NUM_LANES) \
		$(foreach unit,$(PNR_UNITS),--unit '$(unit):$(PNR_PARAMS_$(unit)):$(PNR_PARTS_$(unit))')

# Port budget table of cvt.sdc from the elaborated connections of the small
# build and the port times of its units
BUDGET_ARGS = --top-params NUM_PORTS=1 NUM_LANES=4 --units $(PNR_UNITS) --port-times syn/port_times.txt

.PHONY: port-budgets check-budgets
port-budgets:
	$(PYTHON) syn/port_budgets.py $(BUDGET_ARGS) --write

check-budgets:
	$(PYTHON) syn/port_budgets.py $(BUDGET_ARGS) --check

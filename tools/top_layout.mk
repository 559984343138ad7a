# Layout of the small build's top with the routed units as blocks, after make pnr BUILD=small

TOP_LAYOUT_OUT = $(OUT)/top_layout
TOP_ABSTRACTS = $(TOP_LAYOUT_OUT)/abstract
TOP_CONFIG := $(abspath syn/top_config.mk)
TOP_CHANNEL ?= 16

# The tree builder spends skew on timing unless a limit bounds it, and the
# paths between units have little room for skew
TOP_CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 30
top_flow_results = $(TOP_LAYOUT_OUT)/layout/results/asap7/cvt_top/base

TOP_FLOW_MAKE = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(TOP_CONFIG) WORK_HOME=$(abspath $(TOP_LAYOUT_OUT)/layout) OPENROAD_EXE=$(LAYOUT_EXE) \
	TOP_AREAS=$(abspath $(TOP_LAYOUT_OUT)/floorplan/areas.mk) TOP_MACROS=$(abspath $(TOP_LAYOUT_OUT)/floorplan/macros.tcl) \
	UNIT_LEFS="$(foreach unit,$(PNR_UNITS),$(abspath $(TOP_ABSTRACTS)/$(unit).lef))" \
	UNIT_WC_LIBS="$(foreach unit,$(PNR_UNITS),$(abspath $(TOP_ABSTRACTS)/$(unit)_WC.lib))" \
	UNIT_BC_LIBS="$(foreach unit,$(PNR_UNITS),$(abspath $(TOP_ABSTRACTS)/$(unit)_BC.lib))" \
	UNIT_GDS="$(foreach unit,$(PNR_UNITS),$(call routed,$(unit),gds))" CTS_ARGS="$(TOP_CTS_ARGS)"

.PHONY: top-layout top-layout-run top-abstracts top-layout-check $(addprefix top-abstract-,$(PNR_UNITS))

top-layout-check:
	@test "$(BUILD)" = small || { echo "top-layout lays out the small build"; exit 1; }
	@test -x "$(LAYOUT_EXE)" || { echo "the router is not installed"; exit 1; }
	@test -n "$(PNR_LIBS)" -a -n "$(PNR_BC_LIBS)" || { echo "no libraries from the flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@for unit in $(PNR_UNITS); do for kind in odb v spef gds; do \
		test -s $(PNR_OUT)/$$unit/layout/results/asap7/$$unit/base/6_final.$$kind || { echo "no routed $$unit (6_final.$$kind): run make pnr first"; exit 1; }; \
	done; done
	@test -d $(PNR_OUT)/$(firstword $(PNR_UNITS))/source/rtl || { echo "no copy of rtl/ in $(PNR_OUT)/$(firstword $(PNR_UNITS))/source"; exit 1; }

# Block views of each unit. The models are written from the constraints
# without the driving cell, whose library would be the slow corner's.
$(addprefix top-abstract-,$(PNR_UNITS)): top-abstract-%: top-layout-check
	@mkdir -p $(TOP_ABSTRACTS)
	@grep -v '^set_driving_cell' syn/cvt.sdc > $(TOP_ABSTRACTS)/$*.sdc
	@UNIT=$* WC_LIB_FILES="$(PNR_LIBS)" BC_LIB_FILES="$(PNR_BC_LIBS)" SDC_FILE=$(abspath $(TOP_ABSTRACTS)/$*.sdc) \
		UNIT_DB=$(call routed,$*,odb) UNIT_SPEF=$(call routed,$*,spef) OUT_DIR=$(abspath $(TOP_ABSTRACTS)) \
		$(LAYOUT_EXE) -exit -no_splash $(abspath syn/unit_abstract.tcl) > $(TOP_ABSTRACTS)/$*.log 2>&1 \
		|| { tail -n 20 $(TOP_ABSTRACTS)/$*.log; echo "views of $*: FAIL"; exit 1; }
	@for view in $*.lef $*_WC.lib $*_BC.lib; do \
		test -s $(TOP_ABSTRACTS)/$$view || { echo "views of $*: no $$view"; exit 1; }; \
	done
	@echo "views of $*: written"

top-abstracts: $(addprefix top-abstract-,$(PNR_UNITS))

# Synthesis of the logic outside the units and the floorplan, then the layout
top-layout: top-abstracts
	@rm -rf $(TOP_LAYOUT_OUT)/synth $(TOP_LAYOUT_OUT)/floorplan
	@mkdir -p $(TOP_LAYOUT_OUT)/synth $(TOP_LAYOUT_OUT)/floorplan
	cd $(PNR_OUT)/$(firstword $(PNR_UNITS))/source && $(SYNTHESIS) --top cvt_top $(synth_flags) $(BUILD_PARAMS) \
		--keep-ports $(addprefix --keep ,$(PNR_UNITS)) -o $(abspath $(TOP_LAYOUT_OUT))/synth/kept.v -f rtl/cvt.f \
		> $(abspath $(TOP_LAYOUT_OUT))/synth/synth.log 2>&1 || { tail -n 30 $(abspath $(TOP_LAYOUT_OUT))/synth/synth.log; exit 1; }
	$(PYTHON) syn/drop_modules.py --instances $(TOP_LAYOUT_OUT)/synth/instances.txt \
		$(TOP_LAYOUT_OUT)/synth/kept.v $(TOP_LAYOUT_OUT)/synth/glue.v $(PNR_UNITS)
	@test "$$(wc -l < $(TOP_LAYOUT_OUT)/synth/instances.txt)" -eq "$(words $(PNR_UNITS))" \
		|| { echo "unit instances in $(TOP_LAYOUT_OUT)/synth/instances.txt differ from the units"; exit 1; }
	$(PYTHON) syn/top_floorplan.py --lef-dir $(TOP_ABSTRACTS) --channel $(TOP_CHANNEL) \
		--macros $(TOP_LAYOUT_OUT)/floorplan/macros.tcl --areas $(TOP_LAYOUT_OUT)/floorplan/areas.mk $(PNR_UNITS)
	@$(MAKE) --no-print-directory top-layout-run OUT=$(OUT) BUILD=$(BUILD)

# The stock flow from floorplan to the merged GDS, then timing across the
# hierarchy; runs again alone on the views, glue netlist and floorplan in place
top-layout-run:
	@for file in synth/glue.v synth/instances.txt floorplan/macros.tcl floorplan/areas.mk; do \
		test -s $(TOP_LAYOUT_OUT)/$$file || { echo "no $(TOP_LAYOUT_OUT)/$$file: run make top-layout"; exit 1; }; \
	done
	@rm -rf $(TOP_LAYOUT_OUT)/layout $(TOP_LAYOUT_OUT)/timing $(TOP_LAYOUT_OUT)/summary.txt
	@mkdir -p $(TOP_LAYOUT_OUT)/layout $(TOP_LAYOUT_OUT)/timing
	@date +%s > $(TOP_LAYOUT_OUT)/start.txt
	@echo "top layout: flow from floorplan to GDS, log in $(TOP_LAYOUT_OUT)/layout/flow.log"
	@$(TOP_FLOW_MAKE) SYNTH_NETLIST_FILES=$(abspath $(TOP_LAYOUT_OUT))/synth/glue.v finish \
		> $(TOP_LAYOUT_OUT)/layout/flow.log 2>&1 || { tail -n 30 $(TOP_LAYOUT_OUT)/layout/flow.log; echo "top layout: FAIL, the flow stopped"; exit 1; }
	@echo "top layout: timing across the hierarchy, log in $(TOP_LAYOUT_OUT)/timing/timing.log"
	@WC_LIB_FILES="$(PNR_LIBS)" BC_LIB_FILES="$(PNR_BC_LIBS)" SDC_FILE=$(abspath syn/cvt.sdc) \
		TOP_NETLIST=$(abspath $(top_flow_results))/6_final.v TOP_SPEF=$(abspath $(top_flow_results))/6_final.spef \
		REPORT=$(abspath $(TOP_LAYOUT_OUT))/timing/report.txt \
		UNIT_FILES="$$(while read unit instance; do \
			echo "{$$instance} $(call routed,$$unit,v) $(call routed,$$unit,spef)"; \
		done < $(TOP_LAYOUT_OUT)/synth/instances.txt)" \
		$(LAYOUT_EXE) -exit -no_splash $(abspath syn/top_layout_timing.tcl) > $(TOP_LAYOUT_OUT)/timing/timing.log 2>&1 \
		|| { tail -n 30 $(TOP_LAYOUT_OUT)/timing/timing.log; echo "top layout: FAIL, the timing run stopped"; exit 1; }
	@echo "wall_s $$(( $$(date +%s) - $$(cat $(TOP_LAYOUT_OUT)/start.txt) ))" > $(TOP_LAYOUT_OUT)/wall.txt
	$(PYTHON) syn/top_layout.py --out $(TOP_LAYOUT_OUT) --instances $(words $(PNR_UNITS))

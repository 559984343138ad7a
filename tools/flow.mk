# Layout, equivalence and gate-level commands (see tools/README.rst)

include syn/units.mk

LAYOUT_EXE := $(shell command -v laypnr)
EQUIVALENCE := eqcheck
PNR_OUT = $(OUT)/pnr
PNR_CONFIG := $(abspath syn/config.mk)

# The stock flow runs in a clean environment, so the settings of this make stay out of it
FLOW_MAKE = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG)
flow_value = $(shell $(FLOW_MAKE) -s UNIT=$(1) print-$(2) | sed -n 's/^$(2): //p')

# Slow-corner libraries and barred cells of the layout, also used by synthesis
PNR_LIBS = $(call flow_value,cvt_top,WC_LIB_FILES)
PNR_BC_LIBS = $(call flow_value,cvt_top,BC_LIB_FILES)
PNR_DONT_USE = $(call flow_value,cvt_top,DONT_USE_CELLS)

unit_params = $(addprefix -G,$(PNR_PARAMS_$(1)))
dont_use_flags = $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)')
comma := ,

# Cell count and estimated slack of a synthesis log, as plain figures
synth_figures = { sed -n 's/^Note: \[FLOW-040\] \([0-9]*\) cells.*/cells \1/p' $(1); \
	sed -n 's/^Note: \[FLOW-040\] .* met with \([0-9]*\) ps to spare.*/estimated_slack \1/p' $(1); \
	sed -n 's/^Note: \[FLOW-040\] .* missed by \([0-9]*\) ps.*/estimated_slack -\1/p' $(1); \
	sed -n 's/^Note: \[FLOW-046\] the latest path runs from \([^ ]*\) to \([^;]*\);.*/estimated_path \1 \2/p' $(1); }
yaml_list = [$(subst ' ','$(comma) ',$(patsubst %,'%',$(1)))]

.PHONY: pnr gate $(addprefix unit-,$(PNR_UNITS)) $(addprefix pnr-,$(PNR_UNITS)) $(addprefix eqcheck-,$(PNR_UNITS)) \
	$(addprefix synth-,$(PNR_UNITS)) $(addprefix layout-,$(PNR_UNITS))

# Every unit goes through, then the table; a miss anywhere fails the target.
# Units run side by side under make -j, each layout on NUM_CORES threads.
pnr:
	@mkdir -p $(PNR_OUT)
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix unit-,$(PNR_UNITS)) OUT=$(OUT) BUILD=$(BUILD) || status=1; \
	$(PYTHON) syn/pnr.py summary --out $(PNR_OUT) $(PNR_UNITS) || status=1; \
	exit $$status

$(addprefix unit-,$(PNR_UNITS)): unit-%:
	@mkdir -p $(PNR_OUT)
	@status=0; \
	$(MAKE) --no-print-directory pnr-$* OUT=$(OUT) BUILD=$(BUILD) > $(PNR_OUT)/$*.log 2>&1 || status=1; \
	$(MAKE) --no-print-directory eqcheck-$* OUT=$(OUT) BUILD=$(BUILD) >> $(PNR_OUT)/$*.log 2>&1 || status=1; \
	echo "unit $*: $$( [ $$status -eq 0 ] && echo pass || echo FAIL), log in $(PNR_OUT)/$*.log"; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: layout-%
	$(PYTHON) syn/pnr.py check --out $(PNR_OUT) $*

# Synthesis of one unit and its references for the equivalence check, all from
# one copy of the RTL so that edits during the layout cannot part them. The
# parts of a unit keep their own modules and ports in the netlist, and each also
# gets a synthesis of its own, whose stages guide its proof.
unit_dir = $(abspath $(PNR_OUT)/$(1))
lib_flags = $(addprefix --lib ,$(PNR_LIBS))
synth_flags = $(lib_flags) $(dont_use_flags) --threads $(JOBS) --sdc $(abspath syn/cvt.sdc) --reset rst --same-polarity
part_flags = $(if $(PNR_PARTS_$(1)),--keep-ports $(addprefix --keep ,$(PNR_PARTS_$(1))))

$(addprefix synth-,$(PNR_UNITS)): synth-%:
	@test -n "$(PNR_LIBS)" || { echo "no libraries from the flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/source $(PNR_OUT)/$*/equivalence
	@mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/source $(PNR_OUT)/$*/equivalence/in
	cp -r rtl $(PNR_OUT)/$*/source/
	cd $(PNR_OUT)/$*/source && $(SYNTHESIS) --top $* $(synth_flags) $(call unit_params,$*) $(call part_flags,$*) \
		--stages $(call unit_dir,$*)/equivalence/in/stages -o $(call unit_dir,$*)/synth/$*.v -f rtl/cvt.f \
		> $(call unit_dir,$*)/synth/synth.log 2>&1 || { tail -n 30 $(call unit_dir,$*)/synth/synth.log; exit 1; }
	@$(call synth_figures,$(PNR_OUT)/$*/synth/synth.log) > $(PNR_OUT)/$*/synth/figures.txt
	@cat $(PNR_OUT)/$*/synth/figures.txt
	cd $(PNR_OUT)/$*/source && $(SYNTHESIS) ref --top $* $(lib_flags) $(call unit_params,$*) $(addprefix --blackbox ,$(PNR_PARTS_$*)) \
		-o $(call unit_dir,$*)/equivalence/in/ref.v --findings $(call unit_dir,$*)/equivalence/in/ref.found \
		-f rtl/cvt.f > $(call unit_dir,$*)/synth/ref.log 2>&1 || { tail -n 20 $(call unit_dir,$*)/synth/ref.log; exit 1; }
	@for part in $(PNR_PARTS_$*); do \
		echo "part $$part"; \
		mkdir -p $(PNR_OUT)/$*/equivalence/$$part/in; \
		(cd $(PNR_OUT)/$*/source && $(SYNTHESIS) ref --top $$part $(lib_flags) \
			-o $(call unit_dir,$*)/equivalence/$$part/in/ref.v --findings $(call unit_dir,$*)/equivalence/$$part/in/ref.found \
			-f rtl/cvt.f > $(call unit_dir,$*)/synth/ref_$$part.log 2>&1) || { tail -n 20 $(PNR_OUT)/$*/synth/ref_$$part.log; exit 1; }; \
		(cd $(PNR_OUT)/$*/source && $(SYNTHESIS) --top $$part $(synth_flags) \
			--stages $(call unit_dir,$*)/equivalence/$$part/in/stages -o $(call unit_dir,$*)/synth/$$part.v \
			-f rtl/cvt.f > $(call unit_dir,$*)/synth/synth_$$part.log 2>&1) || { tail -n 30 $(PNR_OUT)/$*/synth/synth_$$part.log; exit 1; }; \
	done

# Layout of one unit under the stock flow, from floorplan to the merged GDS
$(addprefix layout-,$(PNR_UNITS)): layout-%: synth-%
	@test -x "$(LAYOUT_EXE)" || { echo "the router is not installed"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/layout
	@mkdir -p $(PNR_OUT)/$*/layout
	$(FLOW_MAKE) UNIT=$* WORK_HOME=$(abspath $(PNR_OUT)/$*/layout) OPENROAD_EXE=$(LAYOUT_EXE) \
		SYNTH_NETLIST_FILES=$(abspath $(PNR_OUT)/$*/synth/$*.v) finish \
		> $(PNR_OUT)/$*/layout/flow.log 2>&1 || { tail -n 30 $(PNR_OUT)/$*/layout/flow.log; exit 1; }

# Routed netlist against the RTL; only exit 0 counts as equal. A unit with
# parts takes four kinds of proof: each part of the synthesized netlist against
# its RTL, the rest of the unit with the parts as black boxes, and the routed
# netlist against the synthesized one.
EQ_BUDGET ?= 1800

eq_job = sed -e "s|@TOP@|$(2)|g" -e "s|@NET@|$(3)|" -e "s|@BUDGET@|$(EQ_BUDGET)|" \
	-e "s|@LIBS@|$(call yaml_list,$(PNR_LIBS))|" $(abspath tools/$(4)) > $(1)/job.yaml; \
	(cd $(1) && $(EQUIVALENCE) --config job.yaml > check.log 2>&1); code=$$?; \
	if [ $$code -eq 0 ]; then echo "$(5): equal"; \
	else echo "$(5): not proved (exit $$code)"; status=1; fi >> $(EQ_DIR)/proofs.txt

$(addprefix eqcheck-,$(PNR_UNITS)): EQ_DIR = $(call unit_dir,$*)/equivalence
$(addprefix eqcheck-,$(PNR_UNITS)): eqcheck-%:
	@rm -f $(EQ_DIR)/verdict.txt $(EQ_DIR)/proofs.txt $(EQ_DIR)/in/routed.v $(EQ_DIR)/in/net.v
	@test -s $(EQ_DIR)/in/ref.v || { echo "equivalence $*: no reference" | tee $(EQ_DIR)/verdict.txt; exit 1; }
	@test -s $(PNR_OUT)/$*/layout/results/asap7/$*/base/6_final.v || { echo "equivalence $*: no routed netlist" | tee $(EQ_DIR)/verdict.txt; exit 1; }
	@status=0; \
	if [ -z "$(PNR_PARTS_$*)" ]; then \
		cp $(PNR_OUT)/$*/layout/results/asap7/$*/base/6_final.v $(EQ_DIR)/in/routed.v; \
		$(call eq_job,$(EQ_DIR),$*,in/routed.v,eqcheck.yaml,routed $* against its RTL); \
	else \
		for part in $(PNR_PARTS_$*); do \
			cp $(PNR_OUT)/$*/synth/$*.v $(EQ_DIR)/$$part/in/net.v; \
		done; \
		$(foreach part,$(PNR_PARTS_$*),$(call eq_job,$(EQ_DIR)/$(part),$(part),in/net.v,eqcheck.yaml,synthesized $(part) against its RTL);) \
		$(PYTHON) syn/drop_modules.py $(PNR_OUT)/$*/synth/$*.v $(EQ_DIR)/in/net.v $(PNR_PARTS_$*) || status=1; \
		$(call eq_job,$(EQ_DIR),$*,in/net.v,eqcheck.yaml,synthesized $* against its RTL$(comma) parts as black boxes); \
		mkdir -p $(EQ_DIR)/route/in; \
		cp $(PNR_OUT)/$*/synth/$*.v $(EQ_DIR)/route/in/synth.v; \
		cp $(PNR_OUT)/$*/layout/results/asap7/$*/base/6_final.v $(EQ_DIR)/route/in/routed.v; \
		$(call eq_job,$(EQ_DIR)/route,$*,in/routed.v,eqcheck_netlist.yaml,routed $* against synthesized $*); \
	fi; \
	cat $(EQ_DIR)/proofs.txt; \
	if [ $$status -eq 0 ]; then echo "equivalence $*: equal" > $(EQ_DIR)/verdict.txt; \
	else echo "equivalence $*: not proved" > $(EQ_DIR)/verdict.txt; fi; \
	cat $(EQ_DIR)/verdict.txt; exit $$status

# Time that each port needs inside its synthesized unit, after the synth-<unit>
# steps, which the port budgets of syn/cvt.sdc were split from
.PHONY: port-times
port-times:
	@test -x "$(LAYOUT_EXE)" || { echo "the router is not installed"; exit 1; }
	@rm -f $(PNR_OUT)/port_times.txt
	@for unit in $(PNR_UNITS); do \
		test -s $(PNR_OUT)/$$unit/synth/$$unit.v || { echo "no synthesized $$unit: run make synth-$$unit first"; exit 1; }; \
		LIB_FILES="$(PNR_LIBS)" NETLIST=$(abspath $(PNR_OUT))/$$unit/synth/$$unit.v TOP=$$unit \
			OUT_FILE=$(abspath $(PNR_OUT))/$$unit/synth/port_times.txt \
			$(LAYOUT_EXE) -exit -no_splash $(abspath syn/port_times.tcl) > $(PNR_OUT)/$$unit/synth/port_times.log 2>&1 \
			|| { tail -n 20 $(PNR_OUT)/$$unit/synth/port_times.log; exit 1; }; \
		cat $(PNR_OUT)/$$unit/synth/port_times.txt >> $(PNR_OUT)/port_times.txt; \
	done
	@echo "port times in $(PNR_OUT)/port_times.txt"

# Timing of the whole small build from the routed units, after make pnr. The
# logic outside the units comes from a synthesis of cvt_top that keeps the
# units as modules, from the copy of rtl/ that the first unit was built from,
# and the units' modules are then taken out for their routed netlists.
TOP_OUT = $(OUT)/top_timing
UNIT_WIRE_LOAD ?= 20
GLUE_WIRE_LOAD ?= 5
routed = $(abspath $(PNR_OUT)/$(1)/layout/results/asap7/$(1)/base/6_final.$(2))

.PHONY: top-timing
top-timing:
	@test "$(BUILD)" = small || { echo "top-timing reads the unit layouts of the small build"; exit 1; }
	@test -x "$(LAYOUT_EXE)" || { echo "the router is not installed"; exit 1; }
	@test -n "$(PNR_LIBS)" -a -n "$(PNR_BC_LIBS)" || { echo "no libraries from the flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@for unit in $(PNR_UNITS); do for kind in v spef; do \
		test -s $(PNR_OUT)/$$unit/layout/results/asap7/$$unit/base/6_final.$$kind || { echo "no routed $$unit (6_final.$$kind): run make pnr first"; exit 1; }; \
	done; done
	@test -d $(PNR_OUT)/$(firstword $(PNR_UNITS))/source/rtl || { echo "no copy of rtl/ in $(PNR_OUT)/$(firstword $(PNR_UNITS))/source"; exit 1; }
	@rm -rf $(TOP_OUT)
	@mkdir -p $(TOP_OUT)
	cd $(PNR_OUT)/$(firstword $(PNR_UNITS))/source && $(SYNTHESIS) --top cvt_top $(synth_flags) $(BUILD_PARAMS) \
		--keep-ports $(addprefix --keep ,$(PNR_UNITS)) -o $(abspath $(TOP_OUT))/kept.v -f rtl/cvt.f \
		> $(abspath $(TOP_OUT))/synth.log 2>&1 || { tail -n 30 $(abspath $(TOP_OUT))/synth.log; exit 1; }
	$(PYTHON) syn/drop_modules.py --instances $(TOP_OUT)/instances.txt $(TOP_OUT)/kept.v $(TOP_OUT)/glue.v $(PNR_UNITS)
	@test "$$(wc -l < $(TOP_OUT)/instances.txt)" -ge "$(words $(PNR_UNITS))" || { echo "fewer unit instances than units in $(TOP_OUT)/instances.txt"; exit 1; }
	WC_LIB_FILES="$(PNR_LIBS)" BC_LIB_FILES="$(PNR_BC_LIBS)" SDC_FILE=$(abspath syn/cvt.sdc) \
		TOP_NETLIST=$(abspath $(TOP_OUT))/glue.v REPORT=$(abspath $(TOP_OUT))/report.txt \
		UNIT_WIRE_LOAD=$(UNIT_WIRE_LOAD) GLUE_WIRE_LOAD=$(GLUE_WIRE_LOAD) \
		UNIT_FILES="$$(while read unit instance; do \
			echo "{$$instance} $(call routed,$$unit,v) $(call routed,$$unit,spef)"; \
		done < $(TOP_OUT)/instances.txt)" \
		$(LAYOUT_EXE) -exit -no_splash $(abspath syn/top_timing.tcl) > $(TOP_OUT)/timing.log 2>&1 \
		|| { tail -n 30 $(TOP_OUT)/timing.log; echo "top timing: FAIL, the timing run stopped"; exit 1; }
	$(PYTHON) syn/pnr.py top --out $(TOP_OUT) --instances $$(wc -l < $(TOP_OUT)/instances.txt)

# Gate-level reset check and top-level tests of the synthesized design
include dv/gate/gate.mk

GATE_OUT = $(OUT)/gate
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

define gate_test
	@mkdir -p $(OUT)/gate_$(1)
	$(PYTHON) dv/tb/lead_table.py doc/lead_table.rst $(OUT)/gate_$(1)/lead.txt
	$(call sim,gate_$(1),$(GATE_OUT)/gate_top.f,tb_top,-nospecify $(BUILD_PARAMS) +test=$(1) +lead=$(OUT)/gate_$(1)/lead.txt)
	@tail -n 1 $(OUT)/gate_$(1)/sim.log

endef

gate:
	@mkdir -p $(GATE_OUT)
	$(SYNTHESIS) --top cvt_top $(addprefix --lib ,$(PNR_LIBS)) $(dont_use_flags) \
		--threads $(JOBS) --sdc syn/cvt.sdc --reset rst --same-polarity $(BUILD_PARAMS) \
		$(if $(GATE_KEEP),--keep-ports $(addprefix --keep ,$(GATE_KEEP))) -o $(GATE_OUT)/cvt_top.v -f rtl/cvt.f > $(GATE_OUT)/synth.log 2>&1 || { tail -n 30 $(GATE_OUT)/synth.log; exit 1; }
	@sed -n 's/^Note: \[FLOW-04[06]\] //p' $(GATE_OUT)/synth.log
	printf '%s\n' +incdir+rtl/include +incdir+dv/tb dv/gate/tb_gate_reset.sv $(GATE_OUT)/cvt_top.v $(GATE_CELLS) > $(GATE_OUT)/gate.f
	$(call sim,gate_reset,$(GATE_OUT)/gate.f,tb_gate_reset,-nospecify)
	@tail -n 1 $(OUT)/gate_reset/sim.log
	sed 's/^module cvt_top(/module cvt_top_netlist(/' $(GATE_OUT)/cvt_top.v > $(GATE_OUT)/cvt_top_netlist.v
	@test "$$(grep -c '^module cvt_top_netlist(' $(GATE_OUT)/cvt_top_netlist.v)" = 1 || { echo "no cvt_top module in the netlist"; exit 1; }
	printf '%s\n' +define+GATE_NUM_PORTS=$(NUM_PORTS) +define+GATE_NUM_LANES=$(NUM_LANES) -f dv/gate/gate_tb.f \
		$(GATE_OUT)/cvt_top_netlist.v $(GATE_CELLS) > $(GATE_OUT)/gate_top.f
	$(foreach test,$(GATE_TESTS),$(call gate_test,$(test)))

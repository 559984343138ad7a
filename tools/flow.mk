# Layout, equivalence and gate-level commands (see tools/flow.rst)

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

.PHONY: pnr gate $(addprefix pnr-,$(PNR_UNITS)) $(addprefix eqcheck-,$(PNR_UNITS)) \
	$(addprefix synth-,$(PNR_UNITS)) $(addprefix layout-,$(PNR_UNITS))

# Every unit goes through, then the table; a miss anywhere fails the target
pnr:
	@mkdir -p $(PNR_OUT)
	@status=0; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-$$unit OUT=$(OUT) BUILD=$(BUILD) || status=1; \
		$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) eqcheck-$$unit OUT=$(OUT) BUILD=$(BUILD) || status=1; \
	done; \
	$(PYTHON) syn/pnr.py summary --out $(PNR_OUT) $(PNR_UNITS) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: layout-%
	$(PYTHON) syn/pnr.py check --out $(PNR_OUT) $*

# Synthesis of one unit and its reference for the equivalence check, both from
# one copy of the RTL so that edits during the layout cannot part them
$(addprefix synth-,$(PNR_UNITS)): synth-%:
	@test -n "$(PNR_LIBS)" || { echo "no libraries from the flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/source $(PNR_OUT)/$*/equivalence
	@mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/source $(PNR_OUT)/$*/equivalence/in
	cp -r rtl $(PNR_OUT)/$*/source/
	cd $(PNR_OUT)/$*/source && $(SYNTHESIS) --top $* $(addprefix --lib ,$(PNR_LIBS)) $(dont_use_flags) \
		--threads $(JOBS) --sdc $(abspath syn/cvt.sdc) --reset rst --same-polarity $(call unit_params,$*) \
		--stages $(abspath $(PNR_OUT)/$*/equivalence/in/stages) -o $(abspath $(PNR_OUT)/$*/synth/$*.v) -f rtl/cvt.f \
		> $(abspath $(PNR_OUT)/$*/synth/synth.log) 2>&1 || { tail -n 30 $(abspath $(PNR_OUT)/$*/synth/synth.log); exit 1; }
	@$(call synth_figures,$(PNR_OUT)/$*/synth/synth.log) > $(PNR_OUT)/$*/synth/figures.txt
	@cat $(PNR_OUT)/$*/synth/figures.txt
	cd $(PNR_OUT)/$*/source && $(SYNTHESIS) ref --top $* $(addprefix --lib ,$(PNR_LIBS)) $(call unit_params,$*) \
		-o $(abspath $(PNR_OUT)/$*/equivalence/in/ref.v) --findings $(abspath $(PNR_OUT)/$*/equivalence/in/ref.found) \
		-f rtl/cvt.f > $(abspath $(PNR_OUT)/$*/synth/ref.log) 2>&1 || { tail -n 20 $(abspath $(PNR_OUT)/$*/synth/ref.log); exit 1; }

# Layout of one unit under the stock flow, from floorplan to the merged GDS
$(addprefix layout-,$(PNR_UNITS)): layout-%: synth-%
	@test -x "$(LAYOUT_EXE)" || { echo "the router is not installed"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/layout
	@mkdir -p $(PNR_OUT)/$*/layout
	$(FLOW_MAKE) UNIT=$* WORK_HOME=$(abspath $(PNR_OUT)/$*/layout) OPENROAD_EXE=$(LAYOUT_EXE) \
		SYNTH_NETLIST_FILES=$(abspath $(PNR_OUT)/$*/synth/$*.v) finish \
		> $(PNR_OUT)/$*/layout/flow.log 2>&1 || { tail -n 30 $(PNR_OUT)/$*/layout/flow.log; exit 1; }

# Routed netlist against the RTL; only exit 0 counts as equal
$(addprefix eqcheck-,$(PNR_UNITS)): eqcheck-%:
	@rm -f $(PNR_OUT)/$*/equivalence/verdict.txt $(PNR_OUT)/$*/equivalence/in/routed.v
	@test -s $(PNR_OUT)/$*/equivalence/in/ref.v || { echo "equivalence $*: no reference"; exit 1; }
	@test -s $(PNR_OUT)/$*/layout/results/asap7/$*/base/6_final.v || { echo "equivalence $*: no routed netlist" | tee $(PNR_OUT)/$*/equivalence/verdict.txt; exit 1; }
	cp $(PNR_OUT)/$*/layout/results/asap7/$*/base/6_final.v $(PNR_OUT)/$*/equivalence/in/routed.v
	sed -e "s|@TOP@|$*|g" -e "s|@LIBS@|$(call yaml_list,$(PNR_LIBS))|" tools/eqcheck.yaml > $(PNR_OUT)/$*/equivalence/job.yaml
	cd $(PNR_OUT)/$*/equivalence && { $(EQUIVALENCE) --config job.yaml > check.log 2>&1; status=$$?; \
		if [ $$status -eq 0 ]; then echo "equivalence $*: equal" > verdict.txt; \
		else echo "equivalence $*: not proved (exit $$status)" > verdict.txt; fi; \
		cat verdict.txt; grep -m1 "Verdict" check.log; exit $$status; }

# Gate-level reset check and one top-level test of the synthesized design
GATE_OUT = $(OUT)/gate
GATE_TEST ?= tb_smoke
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate:
	@mkdir -p $(GATE_OUT)
	$(SYNTHESIS) --top cvt_top $(addprefix --lib ,$(PNR_LIBS)) $(dont_use_flags) \
		--threads $(JOBS) --sdc syn/cvt.sdc --reset rst --same-polarity $(BUILD_PARAMS) \
		-o $(GATE_OUT)/cvt_top.v -f rtl/cvt.f > $(GATE_OUT)/synth.log 2>&1 || { tail -n 30 $(GATE_OUT)/synth.log; exit 1; }
	@sed -n 's/^Note: \[FLOW-04[06]\] //p' $(GATE_OUT)/synth.log
	printf '%s\n' +incdir+rtl/include +incdir+dv/tb dv/gate/tb_gate_reset.sv $(GATE_OUT)/cvt_top.v $(GATE_CELLS) > $(GATE_OUT)/gate.f
	$(call sim,gate_reset,$(GATE_OUT)/gate.f,tb_gate_reset,-nospecify)
	@tail -n 1 $(OUT)/gate_reset/sim.log
	sed 's/^module cvt_top(/module cvt_top_netlist(/' $(GATE_OUT)/cvt_top.v > $(GATE_OUT)/cvt_top_netlist.v
	@test "$$(grep -c '^module cvt_top_netlist(' $(GATE_OUT)/cvt_top_netlist.v)" = 1 || { echo "no cvt_top module in the netlist"; exit 1; }
	printf '%s\n' +define+GATE_NUM_PORTS=$(NUM_PORTS) +define+GATE_NUM_LANES=$(NUM_LANES) +incdir+rtl/include +incdir+dv/tb \
		dv/tb/cvt_tb_pkg.sv dv/tb/tb_top.sv dv/gate/cvt_top_shell.sv $(GATE_OUT)/cvt_top_netlist.v $(GATE_CELLS) > $(GATE_OUT)/gate_top.f
	@mkdir -p $(OUT)/gate_$(GATE_TEST)
	$(PYTHON) dv/tb/lead_table.py doc/lead_table.rst $(OUT)/gate_$(GATE_TEST)/lead.txt
	$(call sim,gate_$(GATE_TEST),$(GATE_OUT)/gate_top.f,tb_top,-nospecify $(BUILD_PARAMS) +test=$(GATE_TEST) +lead=$(OUT)/gate_$(GATE_TEST)/lead.txt)
	@tail -n 1 $(OUT)/gate_$(GATE_TEST)/sim.log

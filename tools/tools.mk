# Commands of the simulator and of synthesis (see tools/README.rst)

SIMULATOR := poppy
SYNTHESIS := gatesyn

# $(call sim,NAME,FILELIST,TOP,OPTIONS): run one simulation from the repository root
define sim
	@mkdir -p $(OUT)/$(1)
	@$(SIMULATOR) sim -f $(2) --top $(3) --seed $(SEED) $(4) +outdir=$(OUT)/$(1) > $(OUT)/$(1)/sim.log 2>&1 || { tail -n 40 $(OUT)/$(1)/sim.log; echo "simulation $(1) failed, log in $(OUT)/$(1)/sim.log"; exit 1; }
endef

# $(call elab_check,BUILD_PARAMS): synthesis front end refuses latches, loops, undriven and multiply driven nets
define elab_check
	$(SYNTHESIS) lint --top cvt_top --rules chip --no-latches --check-all $(1) -f rtl/cvt.f
endef

# Synthesis of the whole design at the slow corner
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# $(call synth_run,OUTDIR,BUILD_PARAMS)
define synth_run
	@mkdir -p $(1)
	$(SYNTHESIS) --top cvt_top $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(JOBS) --sdc syn/cvt.sdc --same-polarity $(2) -o $(1)/cvt_top.v -f rtl/cvt.f > $(1)/synth.log 2>&1 || { tail -n 30 $(1)/synth.log; exit 1; }
	@grep -iE "slack|area|cells" $(1)/synth.log | tail -n 20
endef

# Options of a run that starts MODULE from random register values
sim_random_start = --two-state=random:$(SEED) --two-state-module $(1)

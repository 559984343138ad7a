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

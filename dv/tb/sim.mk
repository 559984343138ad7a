# Measurement runs of the requirements' targets through the channel model

EBN0 ?=
PPM ?= 0
DELAY ?= -1
FOFF ?= 0
SEEDS ?=
FRAMES ?=
PHASE ?= -1
MOD ?= OQPSK
GAIN ?=
RX_LATE ?=
CHECK ?=
GAPS ?=

# A run is split into parts that run side by side, at most four at once
SIM_JOBS := $(shell j=$(JOBS); [ "$$j" -gt 4 ] 2>/dev/null && j=4; echo $$j)

.PHONY: sim-range sim-acq sim-fer sim-throughput sim-gaps sim-part

# A simulation macro given on the command line (the coverage run's own) is handed
# on to every part, and make -n lists the parts' commands instead of running them.
ifeq ($(origin sim),command line)
export SIM_MACRO := $(value sim)
endif

sim-range sim-acq sim-fer sim-throughput sim-gaps:
	+$(PYTHON) dv/tb/sim_run.py $(patsubst sim-%,%,$@) --out $(OUT)/$@ --build $(BUILD) --seed $(SEED) \
		--jobs $(SIM_JOBS) --k="$(TB_DEC_K_$(BUILD))" --mod="$(MOD)" --ebn0="$(EBN0)" --ppm="$(PPM)" \
		--delay="$(DELAY)" --foff="$(FOFF)" --phase="$(PHASE)" --seeds="$(SEEDS)" --frames="$(FRAMES)" --gaps="$(GAPS)" \
		--gain="$(GAIN)" \
		--rx-late="$(RX_LATE)" $(if $(CHECK),--check) $(if $(findstring n,$(firstword -$(MAKEFLAGS))),--dry-run)

# One part of a run, called by dv/tb/sim_run.py with its own OUT, SEED and plusargs
sim-part:
	$(call tb_run,$(SIM_TEST),$(SIM_PART_ARGS))

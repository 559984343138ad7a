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

# A run is split into parts that run side by side, at most four at once
SIM_JOBS := $(shell j=$(JOBS); [ "$$j" -gt 4 ] 2>/dev/null && j=4; echo $$j)

.PHONY: sim-range sim-acq sim-fer sim-throughput sim-part

sim-range sim-acq sim-fer sim-throughput:
	$(PYTHON) dv/tb/sim_run.py $(patsubst sim-%,%,$@) --out $(OUT)/$@ --build $(BUILD) --seed $(SEED) \
		--jobs $(SIM_JOBS) --k="$(TB_DEC_K_$(BUILD))" --mod="$(MOD)" --ebn0="$(EBN0)" --ppm="$(PPM)" \
		--delay="$(DELAY)" --foff="$(FOFF)" --phase="$(PHASE)" --seeds="$(SEEDS)" --frames="$(FRAMES)" \
		--gain="$(GAIN)" \
		--rx-late="$(RX_LATE)" $(if $(CHECK),--check)

# One part of a run, called by dv/tb/sim_run.py with its own OUT, SEED and plusargs
sim-part:
	$(call tb_run,$(SIM_TEST),$(SIM_PART_ARGS))

# Measurement runs of the requirements' targets through the channel model

EBN0 ?=
PPM ?= 0
DELAY ?= -1
FOFF ?= 0
SEEDS ?= 1
FRAMES ?=
PHASE ?= -1
GAIN ?=

SIM_ARGS = +ppm=$(PPM) +delay=$(DELAY) +foff=$(FOFF) +seeds=$(SEEDS) +phase=$(PHASE) \
	$(if $(EBN0),+ebn0=$(EBN0)) $(if $(FRAMES),+frames=$(FRAMES)) $(if $(GAIN),+gain=$(GAIN))

.PHONY: sim-range sim-acq sim-fer

sim-range:
	$(call tb_run,sim_range,$(SIM_ARGS))
	@grep "^range:" $(OUT)/sim_range/sim.log

sim-acq:
	$(call tb_run,sim_acq,$(SIM_ARGS))
	@grep "^acq:" $(OUT)/sim_acq/sim.log

sim-fer:
	$(call tb_run,sim_fer,$(SIM_ARGS))
	$(PYTHON) dv/tb/fer_table.py $(OUT)/sim_fer/fer.txt --k "$(TB_DEC_K_$(BUILD))"

sim-throughput:
	$(call tb_run,sim_throughput,$(SIM_ARGS))
	@grep "^throughput:" $(OUT)/sim_throughput/sim.log

# Cavite-ISL build, lint and regression

BUILD ?= small
SEED ?= 7
OUT ?= build/$(BUILD)
PYTHON ?= python3
JOBS ?= $(shell nproc)
# --save-times records each test's time for the order of later runs
REGRESS_OPTIONS ?=

ifeq ($(BUILD),large)
NUM_PORTS := 4
NUM_LANES := 16
else ifeq ($(BUILD),small)
NUM_PORTS := 1
NUM_LANES := 4
else
$(error BUILD must be small or large)
endif
BUILD_PARAMS := -GNUM_PORTS=$(NUM_PORTS) -GNUM_LANES=$(NUM_LANES)
SMALL_PARAMS := -GNUM_PORTS=1 -GNUM_LANES=4
LARGE_PARAMS := -GNUM_PORTS=4 -GNUM_LANES=16

TESTS :=
TESTS_small :=
TESTS_large :=
FORMAL :=

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/flow.mk
include tools/top_layout.mk
include $(wildcard dv/cov/coverage.mk)
include $(wildcard dv/unit/*/test.mk)
include $(wildcard dv/tb/test.mk dv/tb/sim.mk)
include $(wildcard dv/formal/*/formal.mk)

.PHONY: all test list-tests lint lint-verilator lint-slang elab formal sim tables synth mutants

all: lint elab test

# REGRESS_SET=release adds the tests of dv/release_tests.txt, which CI leaves out
REGRESS_SET ?= ci

test:
	$(PYTHON) dv/regress.py --build $(BUILD) --set $(REGRESS_SET) --seed $(SEED) --out $(OUT) --jobs $(JOBS) $(REGRESS_OPTIONS)

list-tests:
	@$(PYTHON) dv/test_sets.py --build $(BUILD) --set $(REGRESS_SET) --small "$(TESTS) $(TESTS_small)" \
		--large "$(TESTS) $(TESTS_large)"

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl/include rtl/lint/cvt.vlt -f rtl/cvt.f --top-module cvt_top $(SMALL_PARAMS)
	verilator --lint-only -Wall -Irtl/include rtl/lint/cvt.vlt -f rtl/cvt.f --top-module cvt_top $(LARGE_PARAMS)

lint-slang:
	slang -q -Irtl/include -f rtl/cvt.f --top cvt_top $(SMALL_PARAMS)
	slang -q -Irtl/include -f rtl/cvt.f --top cvt_top $(LARGE_PARAMS)

elab:
	$(call elab_check,$(SMALL_PARAMS))
	$(call elab_check,$(LARGE_PARAMS))

formal: $(addprefix formal-,$(FORMAL))

sim: sim-$(TEST)

tables:
	$(PYTHON) dv/model/gen_code_tables.py --check
	$(PYTHON) dv/model/gen_demap_recip.py --check
	$(PYTHON) dv/model/gen_cfc_sine.py --check
	$(PYTHON) dv/unit/fsync/syndrome_constants.py --check

synth:
	$(call synth_run,$(OUT)/synth,$(BUILD_PARAMS))

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

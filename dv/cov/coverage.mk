# Line and branch coverage of the RTL in Verilator, over the tests of both builds

COV_OUT ?= build/cov
COV_BUILDS ?= small large

.PHONY: coverage

coverage:
	$(PYTHON) dv/cov/run_cov.py --builds $(COV_BUILDS) --seed $(SEED) --jobs $(JOBS) --out $(COV_OUT) $(COV_TESTS)

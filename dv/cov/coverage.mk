# Line and branch coverage of the RTL in Verilator, over the tests of both builds

COV_OUT ?= build/cov
COV_BUILDS ?= small large
# --save-times records each build's and test's time for the order of later runs
COV_OPTIONS ?=

.PHONY: coverage release-regress

# Every test of make test but those of dv/cov/left_out.txt
coverage:
	$(PYTHON) dv/cov/run_cov.py --builds $(COV_BUILDS) --seed $(SEED) --jobs $(JOBS) --out $(COV_OUT) $(COV_OPTIONS) $(COV_TESTS)

# Every test of make test under coverage, the tests left out of CI included
release-regress:
	$(PYTHON) dv/cov/run_cov.py --all --builds $(COV_BUILDS) --seed $(SEED) --jobs $(JOBS) --out build/release $(COV_OPTIONS)

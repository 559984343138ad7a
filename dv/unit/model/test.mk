# Reference model self-tests

TESTS += model_code model_decoder model_demap model_luise model_chain model_chain_targets model_fsync model_coarse

run-model_code:
	@mkdir -p $(OUT)/model_code
	$(PYTHON) dv/unit/model/test_code.py $(SEED) > $(OUT)/model_code/test.log 2>&1 || { cat $(OUT)/model_code/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_code/test.log
	$(PYTHON) dv/model/gen_code_tables.py --check

run-model_decoder:
	@mkdir -p $(OUT)/model_decoder
	$(PYTHON) dv/unit/model/test_decoder.py $(SEED) > $(OUT)/model_decoder/test.log 2>&1 || { cat $(OUT)/model_decoder/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_decoder/test.log

run-model_demap:
	@mkdir -p $(OUT)/model_demap
	$(PYTHON) dv/unit/model/test_demap.py $(SEED) > $(OUT)/model_demap/test.log 2>&1 || { cat $(OUT)/model_demap/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_demap/test.log

run-model_luise:
	@mkdir -p $(OUT)/model_luise
	$(PYTHON) dv/unit/model/test_luise.py $(SEED) > $(OUT)/model_luise/test.log 2>&1 || { cat $(OUT)/model_luise/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_luise/test.log

run-model_chain:
	@mkdir -p $(OUT)/model_chain
	$(PYTHON) dv/unit/model/test_chain.py $(SEED) > $(OUT)/model_chain/test.log 2>&1 || { cat $(OUT)/model_chain/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_chain/test.log

run-model_chain_targets:
	@mkdir -p $(OUT)/model_chain_targets
	$(PYTHON) dv/unit/model/test_chain_targets.py $(SEED) > $(OUT)/model_chain_targets/test.log 2>&1 || { cat $(OUT)/model_chain_targets/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_chain_targets/test.log

run-model_fsync:
	@mkdir -p $(OUT)/model_fsync
	$(PYTHON) dv/unit/model/test_fsync.py $(SEED) > $(OUT)/model_fsync/test.log 2>&1 || { cat $(OUT)/model_fsync/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_fsync/test.log

run-model_coarse:
	@mkdir -p $(OUT)/model_coarse
	$(PYTHON) dv/unit/model/test_coarse.py $(SEED) > $(OUT)/model_coarse/test.log 2>&1 || { cat $(OUT)/model_coarse/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_coarse/test.log

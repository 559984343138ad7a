# Reference model self-tests

TESTS += model_code model_decoder

run-model_code:
	@mkdir -p $(OUT)/model_code
	$(PYTHON) dv/unit/model/test_code.py $(SEED) > $(OUT)/model_code/test.log 2>&1 || { cat $(OUT)/model_code/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_code/test.log
	$(PYTHON) dv/model/gen_code_tables.py --check

run-model_decoder:
	@mkdir -p $(OUT)/model_decoder
	$(PYTHON) dv/unit/model/test_decoder.py $(SEED) > $(OUT)/model_decoder/test.log 2>&1 || { cat $(OUT)/model_decoder/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_decoder/test.log

TESTS += model_demap

run-model_demap:
	@mkdir -p $(OUT)/model_demap
	$(PYTHON) dv/unit/model/test_demap.py $(SEED) > $(OUT)/model_demap/test.log 2>&1 || { cat $(OUT)/model_demap/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_demap/test.log

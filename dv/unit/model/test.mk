# Reference model self-tests

MODEL_TESTS := model_code model_decoder model_demap model_luise model_chain model_chain_targets model_fsync model_coarse
TESTS += $(MODEL_TESTS)

# $(call model_test,NAME): runs dv/unit/model/test_NAME.py, printing its log on a failure
define model_test
	@mkdir -p $(OUT)/model_$(1)
	$(PYTHON) dv/unit/model/test_$(1).py $(SEED) > $(OUT)/model_$(1)/test.log 2>&1 || { cat $(OUT)/model_$(1)/test.log; exit 1; }
	@tail -n 1 $(OUT)/model_$(1)/test.log
endef

$(addprefix run-,$(filter-out model_code,$(MODEL_TESTS))): run-model_%:
	$(call model_test,$*)

run-model_code:
	$(call model_test,code)
	$(PYTHON) dv/model/gen_code_tables.py --check

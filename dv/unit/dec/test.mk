# Decoder unit tests; packets and decoder states are compared with the bit-exact model afterwards

TESTS += dec_random dec_jobq dec_slots dec_reset dec_rate

run-dec_random:
	$(call sim,dec_random,dv/unit/dec/dec.f,tb_dec,$(BUILD_PARAMS) +test=random +frames=$(if $(filter large,$(BUILD)),240,120))
	$(PYTHON) dv/model/check_dec.py $(OUT)/dec_random --min-jobs $(if $(filter large,$(BUILD)),240,120) --kinds random,saturated,erased,noise --saturation

run-dec_jobq:
	$(call sim,dec_jobq,dv/unit/dec/dec.f,tb_dec,$(BUILD_PARAMS) +test=jobq +frames=24)
	$(PYTHON) dv/model/check_dec.py $(OUT)/dec_jobq

run-dec_slots:
	$(call sim,dec_slots,dv/unit/dec/dec.f,tb_dec,$(BUILD_PARAMS) +test=slots +frames=30)
	$(PYTHON) dv/model/check_dec.py $(OUT)/dec_slots

run-dec_reset:
	$(call sim,dec_reset,dv/unit/dec/dec.f,tb_dec,$(BUILD_PARAMS) +test=reset +frames=8)
	$(PYTHON) dv/model/check_dec.py $(OUT)/dec_reset

run-dec_rate:
	$(call sim,dec_rate,dv/unit/dec/dec.f,tb_dec,$(BUILD_PARAMS) +test=rate +frames=12)
	$(PYTHON) dv/model/check_dec.py $(OUT)/dec_rate --min-jobs $(if $(filter large,$(BUILD)),48,12)

# A deliberate test bug on a copy of the tree, which the decoder state check must catch
.PHONY: dec-planted-saturation
dec-planted-saturation:
	$(PYTHON) dv/unit/dec/planted_fault.py saturation --build $(BUILD) --seed $(SEED)

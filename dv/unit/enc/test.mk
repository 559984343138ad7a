# Shared encoder

TESTS += enc_random enc_reset

run-enc_random:
	$(call sim,enc_random,dv/unit/enc/enc.f,tb_enc,+frames=200)
	$(PYTHON) dv/model/check_enc.py $(OUT)/enc_random --min-frames 397

run-enc_reset:
	$(call sim,enc_reset,dv/unit/enc/enc.f,tb_enc,+test=reset +frames=40)
	$(PYTHON) dv/model/check_enc.py $(OUT)/enc_reset --min-frames 49

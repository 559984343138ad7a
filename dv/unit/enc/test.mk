# Shared encoder

TESTS += enc_random

run-enc_random:
	$(call sim,enc_random,dv/unit/enc/enc.f,tb_enc,+frames=200)
	$(PYTHON) dv/model/check_enc.py $(OUT)/enc_random --min-frames 397

# Soft demapper against the bit-exact model

TESTS += demap_random

run-demap_random:
	$(call sim,demap_random,dv/unit/demap/demap.f,tb_demap,+frames=60)
	$(PYTHON) dv/model/check_demap.py $(OUT)/demap_random --min-frames 40
	$(PYTHON) dv/model/gen_demap_recip.py --check

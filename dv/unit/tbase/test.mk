# Time base

TESTS += tbase_directed
TESTS_small += tbase_directed_4

run-tbase_directed:
	$(call sim,tbase_directed,dv/unit/tbase/tbase.f,tb_tbase,-GNUM_PORTS=$(NUM_PORTS))

run-tbase_directed_4:
	$(call sim,tbase_directed_4,dv/unit/tbase/tbase.f,tb_tbase,-GNUM_PORTS=4)

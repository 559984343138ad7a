# Primitive wrappers: FIFO, RAMs, multiplier and synchronizer

TESTS += common_fifo common_ram common_mul

run-common_fifo:
	$(call sim,common_fifo,dv/unit/common/common_fifo.f,tb_common_fifo,)

run-common_ram:
	$(call sim,common_ram,dv/unit/common/common_ram.f,tb_common_ram,)

run-common_mul:
	$(call sim,common_mul,dv/unit/common/common_mul.f,tb_common_mul,)

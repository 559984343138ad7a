# Transmit queues with the shared encoder

TESTS += txq_directed txq_random
TESTS_small += txq_directed_4 txq_random_4

run-txq_directed:
	$(call sim,txq_directed,dv/unit/txq/txq.f,tb_txq,-GNUM_PORTS=$(NUM_PORTS) +test=directed)
	$(PYTHON) dv/model/check_enc.py $(OUT)/txq_directed --min-frames $(NUM_PORTS)

run-txq_random:
	$(call sim,txq_random,dv/unit/txq/txq.f,tb_txq,-GNUM_PORTS=$(NUM_PORTS) +test=random +frames=150)
	$(PYTHON) dv/model/check_enc.py $(OUT)/txq_random --min-frames 20

run-txq_directed_4:
	$(call sim,txq_directed_4,dv/unit/txq/txq.f,tb_txq,-GNUM_PORTS=4 +test=directed)
	$(PYTHON) dv/model/check_enc.py $(OUT)/txq_directed_4 --min-frames 4

run-txq_random_4:
	$(call sim,txq_random_4,dv/unit/txq/txq.f,tb_txq,-GNUM_PORTS=4 +test=random +frames=150)
	$(PYTHON) dv/model/check_enc.py $(OUT)/txq_random_4 --min-frames 80

# Encoder arbiter proof: unbounded (PDR) at two, three and four ports

FORMAL += txq_arb

.PHONY: formal-txq_arb
formal-txq_arb:
	@mkdir -p $(OUT)
	cd dv/formal/txq_arb && sby -f --prefix $(abspath $(OUT))/formal_txq_arb txq_arb.sby

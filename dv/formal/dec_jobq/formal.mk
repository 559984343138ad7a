# Decoder job queue: unbounded proof (PDR) and a 30-cycle bounded run at two ports, depth four

FORMAL += dec_jobq

.PHONY: formal-dec_jobq
formal-dec_jobq:
	@mkdir -p $(OUT)/formal
	cd dv/formal/dec_jobq && sby -f -d $(abspath $(OUT))/formal/dec_jobq_prove dec_jobq.sby prove
	cd dv/formal/dec_jobq && sby -f -d $(abspath $(OUT))/formal/dec_jobq_bmc dec_jobq.sby bmc

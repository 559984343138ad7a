# Receive front end: filter response and tags against a model, DC removal, AGC, reset, loopback from the modulator

TESTS += rxfe_response rxfe_tag rxfe_dc rxfe_agc rxfe_agc_limit rxfe_agc_settle rxfe_agc_steady rxfe_reset rxfe_loop

run-rxfe_response:
	$(call sim,rxfe_response,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=response)

run-rxfe_tag:
	$(call sim,rxfe_tag,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=tag)

run-rxfe_dc:
	$(call sim,rxfe_dc,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=dc)

run-rxfe_agc:
	$(call sim,rxfe_agc,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=agc)

run-rxfe_reset:
	$(call sim,rxfe_reset,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=reset)

run-rxfe_loop:
	$(call sim,rxfe_loop,dv/unit/rxfe/rxfe_loop.f,tb_rxfe_loop,+delay=5)

run-rxfe_agc_settle:
	$(call sim,rxfe_agc_settle,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=agc_settle)

run-rxfe_agc_limit:
	$(call sim,rxfe_agc_limit,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=agc_limit)

run-rxfe_agc_steady:
	$(call sim,rxfe_agc_steady,dv/unit/rxfe/rxfe.f,tb_rxfe,+scenario=agc_steady)

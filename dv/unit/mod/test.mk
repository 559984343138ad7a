# Modulator: launch timing at every mode, slot grid, refusals, mode change, time set, disable

TESTS += mod_launch mod_refuse mod_mode mod_timeset mod_disable

run-mod_launch:
	$(call sim,mod_launch,dv/unit/mod/mod.f,tb_mod,+scenario=launch +jitter=2)

run-mod_refuse:
	$(call sim,mod_refuse,dv/unit/mod/mod.f,tb_mod,+scenario=refuse)

run-mod_mode:
	$(call sim,mod_mode,dv/unit/mod/mod.f,tb_mod,+scenario=mode)

run-mod_timeset:
	$(call sim,mod_timeset,dv/unit/mod/mod.f,tb_mod,+scenario=timeset +jitter=1)

run-mod_disable:
	$(call sim,mod_disable,dv/unit/mod/mod.f,tb_mod,+scenario=disable)

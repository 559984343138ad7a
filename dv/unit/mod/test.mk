# Modulator: launch timing at every mode, slot grid, refusals, mode change, random sequences, time set,
# reset, disable, new-stream limit after a disable or a time set

TESTS += mod_launch mod_refuse mod_off_grid mod_mode mod_timeset mod_disable mod_reset mod_random
TESTS += mod_limit

run-mod_launch:
	$(call sim,mod_launch,dv/unit/mod/mod.f,tb_mod,+scenario=launch +jitter=2)

run-mod_refuse:
	$(call sim,mod_refuse,dv/unit/mod/mod.f,tb_mod,+scenario=refuse)

run-mod_off_grid:
	$(call sim,mod_off_grid,dv/unit/mod/mod.f,tb_mod,+scenario=off_grid +jitter=1)

run-mod_mode:
	$(call sim,mod_mode,dv/unit/mod/mod.f,tb_mod,+scenario=mode)

run-mod_timeset:
	$(call sim,mod_timeset,dv/unit/mod/mod.f,tb_mod,+scenario=timeset +jitter=1)

run-mod_random:
	$(call sim,mod_random,dv/unit/mod/mod.f,tb_mod,+scenario=random +jitter=2)

run-mod_reset:
	$(call sim,mod_reset,dv/unit/mod/mod.f,tb_mod,+scenario=reset)

run-mod_limit:
	$(call sim,mod_limit,dv/unit/mod/mod.f,tb_mod,+scenario=limit +jitter=2)

run-mod_disable:
	$(call sim,mod_disable,dv/unit/mod/mod.f,tb_mod,+scenario=disable)

# The same modulator checks against the project's time base, with the model alongside
TESTS += mod_tbase_launch mod_tbase_timeset mod_tbase_timeset_take mod_tbase_limit

run-mod_tbase_launch:
	$(call sim,mod_tbase_launch,dv/unit/mod/mod_tbase.f,tb_mod,+scenario=launch +log2f=1)

run-mod_tbase_timeset:
	$(call sim,mod_tbase_timeset,dv/unit/mod/mod_tbase.f,tb_mod,+scenario=timeset)

run-mod_tbase_timeset_take:
	$(call sim,mod_tbase_timeset_take,dv/unit/mod/mod_tbase.f,tb_mod,+scenario=timeset_take)

run-mod_tbase_limit:
	$(call sim,mod_tbase_limit,dv/unit/mod/mod_tbase.f,tb_mod,+scenario=limit)

# New-stream limit after a mode change whose new frame is refused behind the count
TESTS += mod_limit_change

run-mod_limit_change:
	$(call sim,mod_limit_change,dv/unit/mod/mod.f,tb_mod,+scenario=limit_change)

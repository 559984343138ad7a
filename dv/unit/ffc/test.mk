# Fourth-power phase-locked loop

TESTS += ffc_lock

FFC_STIM := $(PYTHON) dv/unit/cfc/gen_sync_stim.py
FFC_CHECK := $(PYTHON) dv/unit/ffc/check_ffc.py

# Static phases with a residual offset of 0.2 % of the symbol rate, then a Doppler ramp, at 6 dB
run-ffc_lock:
	$(FFC_STIM) --out $(OUT)/ffc_lock_p0 --mod qpsk --symbols 4000 --ebn0 6 --phase 0 --foff 0.002 --seed $(SEED)
	$(call sim,ffc_lock_p0,dv/unit/ffc/ffc.f,tb_ffc,+mod=1)
	$(FFC_CHECK) $(OUT)/ffc_lock_p0 --rms 6 --bias 2
	$(FFC_STIM) --out $(OUT)/ffc_lock_p30 --mod qpsk --symbols 4000 --ebn0 6 --phase 30 --foff -0.002 --seed $$(($(SEED) + 1))
	$(call sim,ffc_lock_p30,dv/unit/ffc/ffc.f,tb_ffc,+mod=1)
	$(FFC_CHECK) $(OUT)/ffc_lock_p30 --rms 6 --bias 2
	$(FFC_STIM) --out $(OUT)/ffc_lock_p60 --mod qpsk --symbols 4000 --ebn0 6 --phase 60 --foff 0.002 --seed $$(($(SEED) + 2))
	$(call sim,ffc_lock_p60,dv/unit/ffc/ffc.f,tb_ffc,+mod=1)
	$(FFC_CHECK) $(OUT)/ffc_lock_p60 --rms 6 --bias 2
	$(FFC_STIM) --out $(OUT)/ffc_lock_ramp --mod qpsk --symbols 4000 --ebn0 6 --phase 20 --foff -0.002 --ramp 1e-6 --seed $$(($(SEED) + 3))
	$(call sim,ffc_lock_ramp,dv/unit/ffc/ffc.f,tb_ffc,+mod=1)
	$(FFC_CHECK) $(OUT)/ffc_lock_ramp --rms 6 --bias 6
	$(FFC_STIM) --out $(OUT)/ffc_lock_bpsk --mod bpsk --symbols 4000 --ebn0 6 --phase 70 --foff 0.002 --seed $$(($(SEED) + 4))
	$(call sim,ffc_lock_bpsk,dv/unit/ffc/ffc.f,tb_ffc,+mod=0)
	$(FFC_CHECK) $(OUT)/ffc_lock_bpsk --rms 6 --bias 2
	$(FFC_STIM) --out $(OUT)/ffc_lock_oqpsk --mod oqpsk --symbols 4000 --ebn0 6 --phase 40 --foff 0.002 --seed $$(($(SEED) + 5))
	$(call sim,ffc_lock_oqpsk,dv/unit/ffc/ffc.f,tb_ffc,+mod=2)
	$(FFC_CHECK) $(OUT)/ffc_lock_oqpsk --rms 6 --bias 2

# A 180 degree carrier slip after lock leaves the fourth-power loop undisturbed
TESTS += ffc_slip
run-ffc_slip:
	$(FFC_STIM) --out $(OUT)/ffc_slip --mod qpsk --symbols 4000 --ebn0 6 --phase 10 --foff 0.002 --slip-symbol 2500 --slip-deg 180 --seed $(SEED)
	$(call sim,ffc_slip,dv/unit/ffc/ffc.f,tb_ffc,+mod=1)
	$(FFC_CHECK) $(OUT)/ffc_slip --rms 6 --bias 2

# Hand-over of the integrator to the coarse word under a Doppler ramp at 20 dB, against the same chain
# without hand-overs: the total phase must not move at a transfer. The run stops before the chain
# without hand-overs would see the ramp pass the coarse limit and return to acquisition.
TESTS += ffc_transfer
run-ffc_transfer:
	$(FFC_STIM) --out $(OUT)/ffc_transfer --mod qpsk --symbols 3200 --ebn0 20 --phase 25 --foff 0.01 --ramp 1e-6 --seed $(SEED)
	$(call sim,ffc_transfer,dv/unit/ffc/ffc_transfer.f,tb_ffc_transfer,+mod=1 +stim=$(OUT)/ffc_transfer/stim.hex)
	$(call sim,ffc_transfer_plain,dv/unit/ffc/ffc_transfer.f,tb_ffc_transfer,+mod=1 +no_transfer +stim=$(OUT)/ffc_transfer/stim.hex)
	$(PYTHON) dv/unit/ffc/check_transfer.py $(OUT)/ffc_transfer/total_phase.txt $(OUT)/ffc_transfer_plain/total_phase.txt --max-deg 1

-f dv/tb/tb.f
dv/tb/cvt_step_at_lock.sv

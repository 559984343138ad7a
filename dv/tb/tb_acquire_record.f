-f dv/tb/tb.f
dv/tb/cvt_acquire_record.sv

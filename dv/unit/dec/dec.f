+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_fifo.v
rtl/common/cvt_ram_1r1w.v
rtl/dec/cvt_dec_jobq.v
rtl/dec/cvt_dec_slots.v
rtl/dec/cvt_dec_post.v
rtl/dec/cvt_dec_rows.v
rtl/dec/cvt_dec_syndrome.v
rtl/dec/cvt_dec_core.v
rtl/dec/cvt_dec_out.v
rtl/dec/cvt_dec.v
dv/checkers/cvt_fifo_checker.sv
dv/checkers/cvt_ram_1r1w_checker.sv
dv/checkers/cvt_dec_jobq_checker.sv
dv/checkers/cvt_dec_slots_checker.sv
dv/checkers/cvt_dec_core_checker.sv
dv/checkers/cvt_dec_out_checker.sv
dv/checkers/cvt_dec_checker.sv
dv/unit/dec/tb_dec.sv

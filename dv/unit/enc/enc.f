+incdir+rtl/include
rtl/tx/cvt_enc.v
dv/checkers/cvt_enc_checker.sv
dv/unit/enc/tb_enc.sv

+incdir+rtl/include
+incdir+dv/unit/common
rtl/tx/cvt_enc.v
dv/checkers/cvt_enc_checker.sv
dv/unit/enc/tb_enc.sv

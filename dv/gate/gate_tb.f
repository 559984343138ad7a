+incdir+rtl/include
+incdir+dv/tb
dv/checkers/cvt_top_checker.sv
dv/checkers/cvt_enc_syndrome_checker.sv
dv/tb/cvt_tb_pkg.sv
dv/tb/tb_top.sv
dv/gate/cvt_top_shell.sv

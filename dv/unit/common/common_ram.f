+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_ram_sp.v
rtl/common/cvt_ram_1r1w.v
dv/checkers/cvt_ram_sp_checker.sv
dv/checkers/cvt_ram_1r1w_checker.sv
dv/unit/common/tb_common_ram.sv

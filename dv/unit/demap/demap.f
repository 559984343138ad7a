+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_mul12x16.v
rtl/rx/cvt_demap_recip.v
rtl/rx/cvt_demap.v
dv/checkers/cvt_demap_checker.sv
dv/unit/demap/tb_demap.sv

+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_mul12x16.v
rtl/common/cvt_sync.v
dv/unit/common/tb_common_mul.sv

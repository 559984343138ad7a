+incdir+rtl/include
rtl/common/cvt_mul12x16.v
rtl/rx/cvt_tim_farrow.v
dv/unit/tim/tb_tim_farrow.sv

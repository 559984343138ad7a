+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_fifo.v
dv/checkers/cvt_fifo_checker.sv
dv/unit/common/tb_common_fifo.sv

+incdir+rtl/include
+incdir+dv/unit/common
rtl/common/cvt_sync.v
rtl/tx/cvt_tbase.v
dv/checkers/cvt_tbase_checker.sv
dv/unit/tbase/tb_tbase.sv

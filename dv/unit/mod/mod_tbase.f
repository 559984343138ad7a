+incdir+rtl/include
+define+CVT_TB_TBASE
rtl/common/cvt_mul12x16.v
rtl/common/cvt_sync.v
rtl/tx/cvt_tbase.v
rtl/dsp/cvt_hb_coef.v
rtl/dsp/cvt_hb_interp.v
rtl/tx/cvt_mod_ctrl.v
rtl/tx/cvt_mod_symbols.v
rtl/tx/cvt_mod_shape.v
rtl/tx/cvt_mod.v
dv/checkers/cvt_tbase_checker.sv
dv/checkers/cvt_mod_checker.sv
dv/checkers/cvt_mod_ctrl_checker.sv
dv/unit/mod/tb_mod.sv

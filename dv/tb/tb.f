-f rtl/cvt.f
+incdir+dv/tb
dv/checkers/cvt_top_checker.sv
dv/checkers/cvt_rx_port_checker.sv
dv/checkers/cvt_enc_syndrome_checker.sv
dv/checkers/cvt_fsync_search_checker.sv
dv/checkers/cvt_mod_ctrl_checker.sv
dv/checkers/cvt_cover_points.sv
dv/tb/cvt_tb_pkg.sv
dv/tb/tb_top.sv

+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/fsync
rtl/common/cvt_mul12x16.v
rtl/common/cvt_ram_1r1w.v
rtl/rx/cvt_fsync_corr.v
rtl/rx/cvt_fsync_evm.v
rtl/rx/cvt_fsync_fail.v
rtl/rx/cvt_fsync_settle.v
rtl/rx/cvt_fsync_level.v
rtl/rx/cvt_fsync_split.v
rtl/rx/cvt_fsync_stamp.v
rtl/rx/cvt_fsync_search.v
rtl/rx/cvt_fsync_derotate.v
rtl/rx/cvt_fsync_close.v
rtl/rx/cvt_fsync_drift.v
rtl/rx/cvt_fsync.v
rtl/rx/cvt_demap_recip.v
rtl/rx/cvt_demap.v
dv/checkers/cvt_ram_1r1w_checker.sv
dv/checkers/cvt_fsync_checker.sv
dv/checkers/cvt_fsync_search_checker.sv
dv/checkers/cvt_fsync_derotate_checker.sv
dv/checkers/cvt_fsync_close_checker.sv
dv/checkers/cvt_fsync_drift_checker.sv
dv/checkers/cvt_demap_checker.sv
dv/unit/fsync/tb_fsync.sv
dv/unit/fsync/tb_fsync_commit.sv
dv/unit/fsync/tb_fsync_gap.sv
dv/unit/fsync/tb_fsync_search.sv

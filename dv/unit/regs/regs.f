+incdir+rtl/include
rtl/regs/cvt_regs_counter.v
rtl/regs/cvt_regs_port.v
rtl/regs/cvt_regs.v
dv/checkers/cvt_regs_checker.sv
dv/checkers/cvt_regs_counter_checker.sv
dv/unit/regs/regs_model_pkg.sv
dv/unit/regs/tb_regs.sv

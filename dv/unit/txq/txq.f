+incdir+rtl/include
+incdir+dv/unit/common
rtl/tx/cvt_txq_arb.v
rtl/tx/cvt_txq_port.v
rtl/tx/cvt_txq.v
rtl/tx/cvt_enc.v
dv/checkers/cvt_txq_arb_checker.sv
dv/checkers/cvt_txq_port_checker.sv
dv/checkers/cvt_enc_checker.sv
dv/unit/txq/tb_txq.sv

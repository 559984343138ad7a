+incdir+rtl/include
rtl/common/cvt_sync.v
rtl/common/cvt_fifo.v
rtl/common/cvt_ram_sp.v
rtl/common/cvt_ram_1r1w.v
rtl/common/cvt_mul12x16.v
rtl/regs/cvt_regs.v
rtl/tx/cvt_tbase.v
rtl/tx/cvt_txq.v
rtl/tx/cvt_enc.v
rtl/tx/cvt_mod.v
rtl/rx/cvt_rxfe.v
rtl/rx/cvt_cfc.v
rtl/rx/cvt_ffc.v
rtl/rx/cvt_tim.v
rtl/rx/cvt_fsync.v
rtl/rx/cvt_demap.v
rtl/rx/cvt_rx_port.v
rtl/dec/cvt_dec.v
rtl/cvt_top.v

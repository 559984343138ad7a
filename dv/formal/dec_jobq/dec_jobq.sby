[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
timeout 600

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -I . cvt_dec_jobq.v cvt_dec_jobq_formal.sv --top cvt_dec_jobq_formal
prep -top cvt_dec_jobq_formal

[files]
../../../rtl/include/cvt_defs.vh
../../../rtl/dec/cvt_dec_jobq.v
cvt_dec_jobq_formal.sv

[tasks]
prove_2
prove_3
prove_4

[options]
mode prove

[engines]
abc pdr

[script]
prove_2: read_slang -I. -G NUM_PORTS=2 --top txq_arb_props cvt_txq_arb.v txq_arb_props.sv
prove_3: read_slang -I. -G NUM_PORTS=3 --top txq_arb_props cvt_txq_arb.v txq_arb_props.sv
prove_4: read_slang -I. -G NUM_PORTS=4 --top txq_arb_props cvt_txq_arb.v txq_arb_props.sv
prep -top txq_arb_props

[files]
../../../rtl/tx/cvt_txq_arb.v
../../../rtl/include/cvt_defs.vh
txq_arb_props.sv

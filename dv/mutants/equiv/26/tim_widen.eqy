# Timing loop with and without row 26, run by dv/mutants/equiv/prove.sh 26

# The mutant's wider concatenation is assigned to a WIDE_W-bit result, so its
# extra sign bits are cut off again and only the sign extension remains.

[gold]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/rx/cvt_tim_farrow.v rtl/rx/cvt_loop_gear.v rtl/rx/cvt_tim.v --top cvt_tim
prep -top cvt_tim

[gate]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/rx/cvt_tim_farrow.v rtl/rx/cvt_loop_gear.v build/equiv/26/rtl/rx/cvt_tim.v --top cvt_tim
prep -top cvt_tim

[strategy sat]
use sat
depth 10

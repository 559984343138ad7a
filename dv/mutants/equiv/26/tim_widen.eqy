# Timing loop with and without row 26; run from the repository root by prove.sh

[gold]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/rx/cvt_tim_farrow.v rtl/rx/cvt_loop_gear.v rtl/rx/cvt_tim.v --top cvt_tim
prep -top cvt_tim

[gate]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/rx/cvt_tim_farrow.v rtl/rx/cvt_loop_gear.v build/equiv/26/rtl/rx/cvt_tim.v --top cvt_tim
prep -top cvt_tim

[strategy sat]
use sat
depth 10

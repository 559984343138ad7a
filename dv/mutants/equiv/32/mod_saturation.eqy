# Modulator with and without row 32, run by dv/mutants/equiv/prove.sh 32

# A rounded value of exactly 2047 now takes the saturated code 12'h7ff, which
# is also its own low twelve bits, so both codes agree for every input.

# The shaping filter's coefficient ROM is mapped to logic, because the sat
# strategy takes no partition that holds a memory.

[gold]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/dsp/cvt_hb_coef.v rtl/dsp/cvt_hb_interp.v rtl/tx/cvt_mod_ctrl.v rtl/tx/cvt_mod_symbols.v rtl/tx/cvt_mod_shape.v rtl/tx/cvt_mod.v --top cvt_mod
prep -top cvt_mod
memory_map

[gate]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/dsp/cvt_hb_coef.v rtl/dsp/cvt_hb_interp.v rtl/tx/cvt_mod_ctrl.v rtl/tx/cvt_mod_symbols.v rtl/tx/cvt_mod_shape.v build/equiv/32/rtl/tx/cvt_mod.v --top cvt_mod
prep -top cvt_mod
memory_map

[strategy sat]
use sat
depth 10

# Modulator with and without row 35, run by dv/mutants/equiv/prove.sh 35

# Outside a computed sample the mutated filter also accumulates while the
# window runs, but only a computed sample latches the output, and the next
# window restarts the accumulator at its first tap.

# The shaping filter's coefficient ROM is mapped to logic, because the sat
# strategy takes no partition that holds a memory.

[gold]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/dsp/cvt_hb_coef.v rtl/dsp/cvt_hb_interp.v rtl/tx/cvt_mod_ctrl.v rtl/tx/cvt_mod_symbols.v rtl/tx/cvt_mod_shape.v rtl/tx/cvt_mod.v --top cvt_mod
prep -top cvt_mod
memory_map

[gate]
read_slang -Irtl/include rtl/common/cvt_mul12x16.v rtl/dsp/cvt_hb_coef.v rtl/dsp/cvt_hb_interp.v rtl/tx/cvt_mod_ctrl.v rtl/tx/cvt_mod_symbols.v build/equiv/35/rtl/tx/cvt_mod_shape.v rtl/tx/cvt_mod.v --top cvt_mod
prep -top cvt_mod
memory_map

[strategy sat]
use sat
depth 10

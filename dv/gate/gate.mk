# Gate-level run of the synthesized build

# tb_launch_one_ahead sends two frames, so the encoder checker sees jobs
GATE_TESTS ?= tb_smoke tb_launch_one_ahead

# The encoder keeps its module and ports in the netlist, so that its checker binds
GATE_KEEP := cvt_enc

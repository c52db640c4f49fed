[tasks]
one_core
two_cores
one_core_4x4

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
one_core: read_slang -G NUM_CORES=1 lsd_pkg.sv lsd_dispatch.sv lsd_accept_formal.sv --top lsd_accept_formal
one_core_4x4: read_slang -G NUM_CORES=1 -G NT_B=4 -G MOD_B=0 -G K_B=4 lsd_pkg.sv lsd_dispatch.sv lsd_accept_formal.sv --top lsd_accept_formal
two_cores: read_slang -G NUM_CORES=2 lsd_pkg.sv lsd_dispatch.sv lsd_accept_formal.sv --top lsd_accept_formal
prep -top lsd_accept_formal
memory_map
opt -fast

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_dispatch.sv
lsd_accept_formal.sv

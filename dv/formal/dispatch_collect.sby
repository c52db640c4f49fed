[tasks]
c1x1_qpsk_k4
c2x2_qam16_k8
c4x4_qpsk_k4
c2x2_qam16_k8_two_cores

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
c1x1_qpsk_k4: read_slang -G NT=1 -G MODULATION=0 -G K=4 lsd_pkg.sv lsd_dispatch.sv lsd_collect_formal.sv --top lsd_collect_formal
c2x2_qam16_k8: read_slang -G NT=2 -G MODULATION=1 -G K=8 lsd_pkg.sv lsd_dispatch.sv lsd_collect_formal.sv --top lsd_collect_formal
c4x4_qpsk_k4: read_slang -G NT=4 -G MODULATION=0 -G K=4 lsd_pkg.sv lsd_dispatch.sv lsd_collect_formal.sv --top lsd_collect_formal
c2x2_qam16_k8_two_cores: read_slang -G NUM_CORES=2 -G NT=2 -G MODULATION=1 -G K=8 lsd_pkg.sv lsd_dispatch.sv lsd_collect_formal.sv --top lsd_collect_formal
prep -top lsd_collect_formal
memory_map
opt -fast

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_dispatch.sv
lsd_collect_formal.sv

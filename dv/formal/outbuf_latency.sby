[tasks]
backpressure
ready

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
backpressure: read_slang lsd_pkg.sv lsd_advance_tree.sv lsd_outbuf.sv lsd_outbuf_latency_formal.sv --top lsd_outbuf_latency_formal
ready: read_slang -G READY_ALWAYS=1 lsd_pkg.sv lsd_advance_tree.sv lsd_outbuf.sv lsd_outbuf_latency_formal.sv --top lsd_outbuf_latency_formal
prep -top lsd_outbuf_latency_formal
memory_map
opt -fast

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_advance_tree.sv
../../rtl/lsd_outbuf.sv
lsd_outbuf_latency_formal.sv

[options]
mode prove
depth 16

[engines]
abc pdr

[script]
read_slang lsd_pkg.sv lsd_traceback.sv lsd_llr.sv lsd_backend.sv lsd_backend_latency_formal.sv --top lsd_backend_latency_formal
prep -top lsd_backend_latency_formal

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_traceback.sv
../../rtl/lsd_llr.sv
../../rtl/lsd_backend.sv
lsd_backend_latency_formal.sv

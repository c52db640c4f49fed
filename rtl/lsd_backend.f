rtl/lsd_pkg.sv
rtl/lsd_traceback.sv
rtl/lsd_llr.sv
rtl/lsd_backend.sv

rtl/lsd_pkg.sv
rtl/lsd_ram_sp.sv
rtl/lsd_ram_sp_checker.sv
rtl/lsd_chan_store.sv
rtl/lsd_chan_store_checker.sv
rtl/lsd_rotate.sv
rtl/lsd_rotate_checker.sv
rtl/lsd_dispatch.sv
rtl/lsd_vecpath_checker.sv
rtl/lsd_outbuf.sv
rtl/lsd_outbuf_checker.sv

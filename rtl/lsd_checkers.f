rtl/lsd_jobs_checker.sv
rtl/lsd_qr_step_checker.sv
rtl/lsd_qr_checker.sv
rtl/lsd_ram_sp_checker.sv
rtl/lsd_chan_store_checker.sv
rtl/lsd_rotate_checker.sv
rtl/lsd_vecpath_checker.sv
rtl/lsd_outbuf_checker.sv
rtl/lsd_advance_tree_checker.sv
rtl/lsd_flush_checker.sv
rtl/lsd_root_checker.sv
rtl/lsd_merge_checker.sv
rtl/lsd_core_checker.sv
rtl/lsd_backend_checker.sv
rtl/lsd_top_bind.sv
rtl/lsd_cover.sv

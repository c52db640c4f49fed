rtl/lsd_pkg.sv
rtl/lsd_qr_pkg.sv
rtl/lsd_ram_sp.sv
rtl/lsd_regs.sv
rtl/lsd_chan_if.sv
rtl/lsd_bank_ctrl.sv
rtl/lsd_rsqrt_table.sv
rtl/lsd_rsqrt.sv
rtl/lsd_qr_start.sv
rtl/lsd_qr_mul.sv
rtl/lsd_qr_step.sv
rtl/lsd_qr.sv
rtl/lsd_chan_store.sv
rtl/lsd_rotate.sv
rtl/lsd_dispatch.sv
rtl/lsd_child_order.sv
rtl/lsd_root.sv
rtl/lsd_merge.sv
rtl/lsd_metric.sv
rtl/lsd_slot_ctrl.sv
rtl/lsd_core.sv
rtl/lsd_traceback.sv
rtl/lsd_llr.sv
rtl/lsd_backend.sv
rtl/lsd_outbuf.sv
rtl/lsd_advance_tree.sv
rtl/lsd_top.sv

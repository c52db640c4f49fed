rtl/lsd_pkg.sv
rtl/lsd_child_order.sv
rtl/lsd_root.sv
rtl/lsd_root_checker.sv
rtl/lsd_merge.sv
rtl/lsd_merge_checker.sv
rtl/lsd_metric.sv
rtl/lsd_slot_ctrl.sv
rtl/lsd_core.sv
rtl/lsd_core_checker.sv

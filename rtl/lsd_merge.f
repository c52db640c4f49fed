rtl/lsd_pkg.sv
rtl/lsd_merge.sv
rtl/lsd_merge_checker.sv
rtl/lsd_root.sv
rtl/lsd_root_checker.sv

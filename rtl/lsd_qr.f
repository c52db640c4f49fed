rtl/lsd_pkg.sv
rtl/lsd_qr_pkg.sv
rtl/lsd_rsqrt_table.sv
rtl/lsd_rsqrt.sv
rtl/lsd_qr_start.sv
rtl/lsd_qr_mul.sv
rtl/lsd_qr_step.sv
rtl/lsd_qr.sv
rtl/lsd_qr_step_checker.sv
rtl/lsd_qr_checker.sv

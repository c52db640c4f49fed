rtl/lsd_pkg.sv
rtl/lsd_regs.sv
rtl/lsd_chan_if.sv
rtl/lsd_bank_ctrl.sv
rtl/lsd_jobs_checker.sv

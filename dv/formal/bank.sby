[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang lsd_pkg.sv lsd_chan_if.sv lsd_bank_ctrl.sv lsd_bank_formal.sv --top lsd_bank_formal
prep -top lsd_bank_formal

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_chan_if.sv
../../rtl/lsd_bank_ctrl.sv
lsd_bank_formal.sv

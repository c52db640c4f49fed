[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang lsd_pkg.sv lsd_advance_tree.sv lsd_dispatch.sv lsd_freeze_formal.sv --top lsd_freeze_formal
prep -top lsd_freeze_formal
memory_map
opt -fast

[files]
../../rtl/lsd_pkg.sv
../../rtl/lsd_advance_tree.sv
../../rtl/lsd_dispatch.sv
lsd_freeze_formal.sv

[tasks]
control
sorted
subset
smallest
reach

[options]
~reach: mode prove
~reach: depth 2
reach: mode cover
reach: depth 5
timeout 600

[engines]
smtbmc yices

[script]
control: read_slang -D PROVE_CONTROL lsd_pkg.sv lsd_merge.sv lsd_merge_formal.sv --top lsd_merge_formal
sorted: read_slang -D PROVE_SORTED lsd_pkg.sv lsd_merge.sv lsd_merge_formal.sv --top lsd_merge_formal
subset: read_slang -D PROVE_SUBSET lsd_pkg.sv lsd_merge.sv lsd_merge_formal.sv --top lsd_merge_formal
smallest: read_slang -D PROVE_SMALLEST lsd_pkg.sv lsd_merge.sv lsd_merge_formal.sv --top lsd_merge_formal
reach: read_slang -D REACH lsd_pkg.sv lsd_merge.sv lsd_merge_formal.sv --top lsd_merge_formal
prep -top lsd_merge_formal

[files]
../../../rtl/lsd_pkg.sv
../../../rtl/lsd_merge.sv
lsd_merge_formal.sv

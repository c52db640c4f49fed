[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 30

[engines]
prove: smtbmc yices
bmc: smtbmc yices

[script]
read_slang lsd_ldpc_pkg.sv lsd_ldpc_code_rom.sv lsd_ldpc_seq.sv lsd_ldpc_seq_formal.sv --top lsd_ldpc_seq_formal --unroll-limit=100000
prep -top lsd_ldpc_seq_formal
async2sync
memory_map
opt -fast

[files]
../../../rtl/ldpc/lsd_ldpc_pkg.sv
../../../rtl/ldpc/lsd_ldpc_code_rom.sv
../../../rtl/ldpc/lsd_ldpc_seq.sv
lsd_ldpc_seq_formal.sv

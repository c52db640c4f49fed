[tasks]
small_prove small bitwuzla
small_cover small small_bounded yices
small_bmc small small_bounded bitwuzla
full_bmc full bitwuzla
full_cover full bitwuzla

[options]
small_prove: mode prove
small_prove: depth 2
small_cover: mode cover
small_cover: depth 20
small_bmc: mode bmc
small_bmc: depth 20
full_bmc: mode bmc
full_cover: mode cover
full: depth 22
small: timeout 280
full: timeout 1200
full: vcd off

[engines]
yices: smtbmc yices
bitwuzla: smtbmc bitwuzla

[script]
small_prove: read_slang -G TABLE_WEIGHT=4 lsd_ldpc_pkg.sv lsd_ldpc_code_rom_small.sv lsd_ldpc_seq.sv lsd_ldpc_seq_formal.sv --top lsd_ldpc_seq_formal --unroll-limit=100000
small_bounded: read_slang -D LSD_FORMAL_BOUNDED lsd_ldpc_pkg.sv lsd_ldpc_code_rom_small.sv lsd_ldpc_seq.sv lsd_ldpc_seq_formal.sv --top lsd_ldpc_seq_formal
full: read_slang -D LSD_FORMAL_BOUNDED -D LSD_FORMAL_FULL_TABLE lsd_ldpc_pkg.sv lsd_ldpc_code_rom.sv lsd_ldpc_seq.sv lsd_ldpc_seq_formal.sv --top lsd_ldpc_seq_formal
prep -top lsd_ldpc_seq_formal
async2sync
memory_map
opt -fast

[files]
../../../rtl/ldpc/lsd_ldpc_pkg.sv
small: lsd_ldpc_code_rom_small.sv
full: ../../../rtl/ldpc/lsd_ldpc_code_rom.sv
../../../rtl/ldpc/lsd_ldpc_seq.sv
lsd_ldpc_seq_formal.sv

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang lsd_ldpc_pkg.sv lsd_ldpc_dispatch.sv lsd_ldpc_output.sv lsd_ldpc_flow_formal.sv --top lsd_ldpc_flow_formal
prep -top lsd_ldpc_flow_formal
async2sync
opt -fast

[files]
../../../rtl/ldpc/lsd_ldpc_pkg.sv
../../../rtl/ldpc/lsd_ldpc_dispatch.sv
../../../rtl/ldpc/lsd_ldpc_output.sv
lsd_ldpc_flow_formal.sv

dv/ldpc/ram/lsd_ldpc_regfile_model.sv
dv/ldpc/ram/fakeregfile_32x46.sv
dv/ldpc/ram/fakeregfile_64x64.sv
dv/ldpc/ram/fakeregfile_128x64.sv

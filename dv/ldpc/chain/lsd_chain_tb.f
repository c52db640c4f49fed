--timescale 1ns/1ps
dv/tb/lsd_axis_source.sv
dv/tb/lsd_axis_sink.sv
dv/tb/lsd_apb_master.sv
dv/ldpc/chain/lsd_chain_deparser.sv
dv/ldpc/chain/tb_lsd_chain.sv

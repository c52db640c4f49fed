--timescale 1ns/1ps
dv/ldpc/tb/lsd_ldpc_axis_source.sv
dv/ldpc/tb/lsd_ldpc_axis_sink.sv
dv/ldpc/tb/lsd_ldpc_apb_master.sv
dv/ldpc/tb/lsd_ldpc_port_checker.sv
dv/ldpc/tb/lsd_ldpc_reset_checker.sv
dv/ldpc/tb/lsd_ldpc_tb_bind.sv
dv/ldpc/tb/tb_lsd_ldpc.sv

--timescale 1ns/1ps
dv/tb/lsd_axis_source.sv
dv/tb/lsd_axis_sink.sv
dv/tb/lsd_apb_master.sv
dv/tb/lsd_tb_reset_checker.sv
dv/tb/lsd_tb.sv

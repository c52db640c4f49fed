rtl/ldpc/lsd_ldpc_ram_checker.sv
rtl/ldpc/lsd_ldpc_datapath_checker.sv
rtl/ldpc/lsd_ldpc_core_checker.sv
rtl/ldpc/lsd_ldpc_core_bind.sv
rtl/ldpc/lsd_ldpc_regs_checker.sv
rtl/ldpc/lsd_ldpc_input_checker.sv
rtl/ldpc/lsd_ldpc_dispatch_checker.sv
rtl/ldpc/lsd_ldpc_output_checker.sv
rtl/ldpc/lsd_ldpc_flow_checker.sv
rtl/ldpc/lsd_ldpc_top_bind.sv
rtl/ldpc/lsd_ldpc_cover.sv

rtl/ldpc/lsd_ldpc_pkg.sv
rtl/ldpc/lsd_ldpc_code_rom.sv
rtl/ldpc/lsd_ldpc_ram.sv
rtl/ldpc/lsd_ldpc_shifter.sv
rtl/ldpc/lsd_ldpc_cn.sv
rtl/ldpc/lsd_ldpc_update.sv
rtl/ldpc/lsd_ldpc_msg_mem.sv
rtl/ldpc/lsd_ldpc_app_mem.sv
rtl/ldpc/lsd_ldpc_q_fifo.sv
rtl/ldpc/lsd_ldpc_datapath.sv
rtl/ldpc/lsd_ldpc_seq.sv
rtl/ldpc/lsd_ldpc_core.sv

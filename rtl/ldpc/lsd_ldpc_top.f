-f rtl/ldpc/lsd_ldpc_core.f
rtl/ldpc/lsd_ldpc_regs.sv
rtl/ldpc/lsd_ldpc_rate_match.sv
rtl/ldpc/lsd_ldpc_framing.sv
rtl/ldpc/lsd_ldpc_input_buffer.sv
rtl/ldpc/lsd_ldpc_input.sv
rtl/ldpc/lsd_ldpc_dispatch.sv
rtl/ldpc/lsd_ldpc_output.sv
rtl/ldpc/lsd_ldpc_top.sv

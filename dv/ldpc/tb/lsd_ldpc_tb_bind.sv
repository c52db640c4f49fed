// Port checker of the testbench, bound into the decoder top
// A netlist has no parameter to take the core count from, so it comes with the build
`ifdef LSD_NETLIST
`define LSD_LDPC_CHECKER_CORES `LSD_NUM_CORES
`else
`define LSD_LDPC_CHECKER_CORES NUM_CORES
`endif

bind lsd_ldpc_top lsd_ldpc_port_checker #(
    .NUM_CORES(`LSD_LDPC_CHECKER_CORES)
) u_tb_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .s_axis_llr_tuser(s_axis_llr_tuser),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .m_axis_bits_tready(m_axis_bits_tready),
    .m_axis_bits_tlast(m_axis_bits_tlast),
    .m_axis_bits_tuser(m_axis_bits_tuser),
    .irq(irq),
    .input_side(tb_lsd_ldpc.llr_side)
);

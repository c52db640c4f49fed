// Checkers of the register, dispatch and output units, bound beside each unit in the unit tests
bind lsd_ldpc_regs lsd_ldpc_regs_checker u_regs_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .paddr                     (paddr),
    .psel                      (psel),
    .penable                   (penable),
    .pwrite                    (pwrite),
    .pwdata                    (pwdata),
    .pstrb                     (pstrb),
    .prdata                    (prdata),
    .pready                    (pready),
    .pslverr                   (pslverr),
    .input_regs_framing_error  (input_regs_framing_error),
    .input_regs_config_error   (input_regs_config_error),
    .output_regs_codeword      (output_regs_codeword),
    .output_regs_criterion_fail(output_regs_criterion_fail),
    .output_regs_job_end       (output_regs_job_end),
    .job_table                 (job_q),
    .irq_status                (irq_status_q),
    .irq_enable                (irq_enable_q),
    .count                     (count_q),
    .regs_flush                (regs_flush),
    .irq                       (irq)
);

bind lsd_ldpc_dispatch lsd_ldpc_dispatch_checker #(
    .NUM_CORES(NUM_CORES)
) u_dispatch_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dispatch_input_free     (dispatch_input_free),
    .dispatch_input_slot     (dispatch_input_slot),
    .input_dispatch_claim    (input_dispatch_claim),
    .input_dispatch_meta     (input_dispatch_meta),
    .core_dispatch_done_valid(core_dispatch_done_valid),
    .core_dispatch_done_slot (core_dispatch_done_slot),
    .dispatch_output_valid   (dispatch_output_valid),
    .dispatch_output_slot    (dispatch_output_slot),
    .dispatch_output_meta    (dispatch_output_meta),
    .dispatch_output_status  (dispatch_output_status),
    .output_dispatch_release (output_dispatch_release),
    .output_dispatch_sending (output_dispatch_sending),
    .dispatch_regs_busy      (dispatch_regs_busy),
    .regs_flush              (regs_flush),
    .state                   (state_q),
    .meta                    (meta_q),
    .fill                    (fill_q),
    .output_pointer          (output_q)
);

bind lsd_ldpc_output lsd_ldpc_output_checker u_output_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .dispatch_output_valid     (dispatch_output_valid),
    .dispatch_output_slot      (dispatch_output_slot),
    .dispatch_output_meta      (dispatch_output_meta),
    .dispatch_output_status    (dispatch_output_status),
    .output_dispatch_release   (output_dispatch_release),
    .output_dispatch_sending   (output_dispatch_sending),
    .output_core_read_column   (output_core_read_column),
    .m_axis_bits_tvalid        (m_axis_bits_tvalid),
    .m_axis_bits_tready        (m_axis_bits_tready),
    .m_axis_bits_tdata         (m_axis_bits_tdata),
    .m_axis_bits_tlast         (m_axis_bits_tlast),
    .m_axis_bits_tuser         (m_axis_bits_tuser),
    .output_regs_codeword      (output_regs_codeword),
    .output_regs_criterion_fail(output_regs_criterion_fail),
    .output_regs_job_end       (output_regs_job_end),
    .output_regs_sending       (output_regs_sending),
    .regs_flush                (regs_flush)
);

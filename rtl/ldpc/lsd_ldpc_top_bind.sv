// Checkers of the decoder's input, register, dispatch and output units, and of the item flow
`ifndef SYNTHESIS
bind lsd_ldpc_input lsd_ldpc_input_checker #(
    .NUM_CORES(NUM_CORES)
) u_input_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_flush              (regs_flush),
    .s_axis_llr_tvalid       (s_axis_llr_tvalid),
    .s_axis_llr_tready       (s_axis_llr_tready),
    .input_regs_framing_error(input_regs_framing_error),
    .dispatch_input_free     (dispatch_input_free),
    .input_dispatch_claim    (input_dispatch_claim),
    .input_dispatch_meta     (input_dispatch_meta),
    .input_core_load_valid   (input_core_load_valid),
    .input_core_load_column  (input_core_load_column),
    .input_core_load_row     (input_core_load_row),
    .input_core_start_valid  (input_core_start_valid),
    .input_core_start_cfg    (input_core_start_cfg),
    .queue_count             (queue_count_q),
    .buffer_push             (buffer_input_push),
    .marker_push             (framing_input_marker_valid),
    .copy_idle               (buffer_input_copy_idle),
    .half_state              (u_buffer.half_state_q),
    .buffer_full             (buffer_framing_full),
    .fill_active             (u_buffer.fill_active_q),
    .fill_half               (u_buffer.fill_half_q),
    .capture                 (u_buffer.capture),
    .row                     (u_buffer.row_q),
    .prefetch_row            (u_buffer.prefetch_row_q),
    .ram_read_enable         (u_buffer.ram_read_enable),
    .ram_read_address        (u_buffer.ram_read_address),
    .ram_write_enable        (u_buffer.ram_write_enable),
    .ram_write_address       (u_buffer.write_row_q),
    .load_cfg                (u_buffer.load_cfg_q)
);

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

bind lsd_ldpc_top lsd_ldpc_flow_checker #(
    .NUM_CORES(NUM_CORES)
) u_flow_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_flush               (regs_flush),
    .input_dispatch_claim     (input_dispatch_claim),
    .input_dispatch_meta      (input_dispatch_meta),
    .dispatch_input_slot      (dispatch_input_slot),
    .input_core_load_valid    (input_core_load_valid),
    .input_core_load_slot     (input_core_load_slot),
    .input_core_start_valid   (input_core_start_valid),
    .input_core_start_slot    (input_core_start_slot),
    .core_dispatch_done_valid (core_dispatch_done_valid),
    .core_dispatch_done_slot  (core_dispatch_done_slot),
    .core_dispatch_done_status(core_dispatch_done_status),
    .output_active            (u_output.active_q),
    .output_accept            (u_output.accept),
    .output_item_core         (u_output.item_core_q),
    .output_item_local_slot   (u_output.item_local_slot_q),
    .output_offer_core        (u_output.offer_core),
    .output_offer_local_slot  (u_output.offer_local_slot),
    .m_axis_bits_tvalid       (m_axis_bits_tvalid),
    .m_axis_bits_tready       (m_axis_bits_tready),
    .m_axis_bits_tlast        (m_axis_bits_tlast),
    .m_axis_bits_tuser        (m_axis_bits_tuser)
);
`endif

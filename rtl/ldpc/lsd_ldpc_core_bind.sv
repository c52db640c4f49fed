// Checkers of the decoding core and its datapath
`ifndef SYNTHESIS
bind lsd_ldpc_core lsd_ldpc_core_checker u_core_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .flush                    (flush),
    .input_core_load_valid    (input_core_load_valid),
    .input_core_load_slot     (input_core_load_slot),
    .input_core_load_column   (input_core_load_column),
    .input_core_start_valid   (input_core_start_valid),
    .input_core_start_slot    (input_core_start_slot),
    .input_core_start_cfg     (input_core_start_cfg),
    .core_dispatch_done_valid (core_dispatch_done_valid),
    .core_dispatch_done_slot  (core_dispatch_done_slot),
    .core_dispatch_done_status(core_dispatch_done_status),
    .seq_datapath_read_valid  (seq_datapath_read_valid),
    .seq_datapath_read        (seq_datapath_read),
    .seq_datapath_write_valid (seq_datapath_write_valid),
    .seq_datapath_write       (seq_datapath_write),
    .datapath_seq_result_valid(datapath_seq_result_valid),
    .datapath_seq_result      (datapath_seq_result)
);

bind lsd_ldpc_datapath lsd_ldpc_datapath_checker #(
    .FIFO_DEPTH  (Q_FIFO_DEPTH),
    .FIFO_LEVEL_W(FIFO_LEVEL_W)
) u_datapath_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .seq_datapath_read_valid(seq_datapath_read_valid),
    .seq_datapath_read(seq_datapath_read),
    .seq_datapath_write_valid(seq_datapath_write_valid),
    .seq_datapath_write(seq_datapath_write),
    .datapath_seq_result_valid(datapath_seq_result_valid),
    .datapath_seq_result(datapath_seq_result),
    .core_datapath_load_valid(core_datapath_load_valid),
    .core_datapath_load_slot(core_datapath_load_slot),
    .core_datapath_load_row(core_datapath_load_row),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .fifo_level(fifo_level),
    .read2_valid_q(read2_valid_q),
    .read2_q(read2_q),
    .app_read_row(app_read_row),
    .read4_valid_q(read4_valid_q),
    .read4_fold(read4_fold),
    .read4_q(read4_q),
    .q4_q(q4_q),
    .layer_close(layer_close),
    .read5_q(read5_q),
    .close6_valid_q(close6_valid_q),
    .close6_slot_q(close6_slot_q),
    .close6_iteration_last_q(close6_iteration_last_q),
    .update_write(update_write),
    .write5_q(write5_q),
    .app5_q(app5_q),
    .write6_valid_q(write6_valid_q),
    .write6_slot_q(write6_slot_q),
    .write6_iteration_last_q(write6_iteration_last_q),
    .closed_valid_q(closed_valid_q)
);
`endif

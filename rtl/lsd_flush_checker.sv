// Flush empties the vector path whatever the advance leaves are
module lsd_flush_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush,
    input logic [WIDTH-1:0] valid
);

  // No valid bit survives a flush cycle, even one in which the unit's leaves are low
  flush_clears_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (valid == '0));

endmodule

`ifndef SYNTHESIS
bind lsd_chan_store lsd_flush_checker #(
    .WIDTH(3)
) store_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({rd_done_q, read_valid_s1_q, store_valid_q})
);

bind lsd_rotate lsd_flush_checker #(
    .WIDTH(3)
) rotate_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({busy_q, prod_valid_q, out_valid_q})
);

bind lsd_dispatch lsd_flush_checker #(
    .WIDTH(NUM_STAGES + NUM_CORES + 4)
) dispatch_flush_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({stage_valid_q, ctx_valid_q, be_valid_q, queue_count_q != '0, release_q, err_unloaded_q})
);

bind lsd_core lsd_flush_checker #(
    .WIDTH(3 + 2 * NUM_SLOTS_PER_CORE)
) core_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({root_start_valid, sel_valid, mrg_live, store_pending, store_valid})
);

bind lsd_slot_ctrl lsd_flush_checker #(
    .WIDTH(7)
) slot_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({busy_q, pending_q, active_q, early_valid_q})
);

bind lsd_root lsd_flush_checker #(
    .WIDTH(5)
) root_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({valid_s1, valid_s2, emit_active, root_wr_valid})
);

bind lsd_metric lsd_flush_checker #(
    .WIDTH(3)
) metric_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({slc_valid, sqr_valid, add_valid})
);

bind lsd_traceback lsd_flush_checker #(
    .WIDTH(3)
) traceback_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({valid_s1, valid_s2, trace_llr_valid_s3})
);

bind lsd_llr lsd_flush_checker #(
    .WIDTH(7)
) llr_flush_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid({stream_busy, stream_valid_s4, valid_s5, valid_s6, valid_s7, valid_s8, beat_valid})
);
`endif

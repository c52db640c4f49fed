// Assertions of the core datapath
module lsd_ldpc_datapath_checker
  import lsd_ldpc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 128,
    parameter int unsigned FIFO_LEVEL_W = 8
) (
    input logic clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush,

    // The checks read only some fields of the issues and rows
    /* verilator lint_off UNUSEDSIGNAL */

    // Ports of the datapath
    input logic              seq_datapath_read_valid,
    input read_issue_t       seq_datapath_read,
    input logic              seq_datapath_write_valid,
    input write_issue_t      seq_datapath_write,
    input logic              datapath_seq_result_valid,
    input iteration_result_t datapath_seq_result,
    input logic              core_datapath_load_valid,
    input logic              core_datapath_load_slot,
    input llr_row_t          core_datapath_load_row,

    // Q FIFO
    input logic                    fifo_push,
    input logic                    fifo_pop,
    input logic [FIFO_LEVEL_W-1:0] fifo_level,

    // Read path
    input logic        read2_valid_q,
    input read_issue_t read2_q,
    input app_row_t    app_read_row,
    input logic        read4_valid_q,
    input logic        read4_fold,
    input read_issue_t read4_q,
    input app_row_t    q4_q,
    input logic        layer_close,
    input read_issue_t read5_q,
    input logic        close6_valid_q,
    input logic        close6_slot_q,
    input logic        close6_iteration_last_q,

    // Write path
    input logic                              update_write,
    input write_issue_t                      write5_q,
    input app_row_t                          app5_q,
    input logic                              write6_valid_q,
    input logic                              write6_slot_q,
    input logic                              write6_iteration_last_q,
    input logic         [SLOTS_PER_CORE-1:0] closed_valid_q
);

  localparam int unsigned RESULT_DELAY = WRITE_TO_RESULT - 1;
  localparam int unsigned RECORDS = SLOTS_PER_CORE << LAYER_W;
  localparam int unsigned SIGNS = SLOTS_PER_CORE << EDGE_W;

  function automatic logic upper_lanes_zero(app_row_t row, code_t code);
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      if (r >= code_z(code) && row[r] != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic load_in_range(llr_row_t row);
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      if (row[r] == llr_t'(-128)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Q FIFO level
  fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> 32'(fifo_level) < FIFO_DEPTH);

  fifo_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_level != '0);

  // Records and signs pending between a read and the write of its message
  logic [RECORDS-1:0] record_pending_q;
  logic [SIGNS-1:0] sign_pending_q;
  logic [LAYER_W:0] read_record;
  logic [EDGE_W:0] read_sign;

  assign read_record = {seq_datapath_read.slot, seq_datapath_read.layer};
  assign read_sign   = {seq_datapath_read.slot, seq_datapath_read.edge_index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= '0;
    end else if (flush) begin
      record_pending_q <= '0;
    end else begin
      if (layer_close) begin
        record_pending_q[{read5_q.slot, read5_q.layer}] <= 1'b0;
      end
      if (seq_datapath_read_valid && seq_datapath_read.last) begin
        record_pending_q[read_record] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_pending_q <= '0;
    end else if (flush) begin
      sign_pending_q <= '0;
    end else begin
      if (read4_fold) begin
        sign_pending_q[{read4_q.slot, read4_q.edge_index}] <= 1'b0;
      end
      if (seq_datapath_read_valid) begin
        sign_pending_q[read_sign] <= 1'b1;
      end
    end
  end

  record_read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_datapath_read_valid && !seq_datapath_read.first_iteration) |->
      !record_pending_q[read_record]);

  sign_read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_datapath_read_valid && !seq_datapath_read.first_iteration) |->
      !sign_pending_q[read_sign]);

  // APP memory ports
  load_update_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (core_datapath_load_valid && update_write) |-> (core_datapath_load_slot != write5_q.slot));

  load_not_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (core_datapath_load_valid && seq_datapath_read_valid) |->
      (core_datapath_load_slot != seq_datapath_read.slot));

  app_read_write_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_datapath_read_valid && update_write) |->
      (seq_datapath_read.slot != write5_q.slot || seq_datapath_read.column != write5_q.column));

  load_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) core_datapath_load_valid |-> load_in_range(
      core_datapath_load_row
  ));

  // State sets
  read_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_read_valid |-> 32'(seq_datapath_read.set) < STATE_SETS);

  write_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_write_valid |-> 32'(seq_datapath_write.set) < STATE_SETS);

  // A closing set is never the one a read folds into
  close_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (layer_close && read4_fold) |-> read4_q.set != read5_q.set);

  // Lanes Z to 80
  read_lanes_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) read2_valid_q |-> upper_lanes_zero(
      app_read_row, read2_q.code
  ));

  q_lanes_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) read4_valid_q |-> upper_lanes_zero(
      q4_q, read4_q.code
  ));

  write_lanes_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) update_write |-> upper_lanes_zero(
      app5_q, write5_q.code
  ));

  // A read close leaves one flag per slot, and the write close takes it
  read_close_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close6_valid_q && close6_iteration_last_q) |-> !closed_valid_q[close6_slot_q]);

  write_close_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write6_valid_q && write6_iteration_last_q && !flush) |-> closed_valid_q[write6_slot_q]);

  // Result exactly WRITE_TO_RESULT cycles after the issue of a write with iteration_last
  logic [RESULT_DELAY-1:0] due_q;
  logic [RESULT_DELAY-1:0] due_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
      due_slot_q <= '0;
    end else begin
      due_q <= {due_q[RESULT_DELAY-2:0], seq_datapath_write_valid &&
                seq_datapath_write.iteration_last} & {RESULT_DELAY{!flush}};
      due_slot_q <= {due_slot_q[RESULT_DELAY-2:0], seq_datapath_write.slot};
    end
  end

  result_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      datapath_seq_result_valid == (due_q[RESULT_DELAY-1] && !flush));

  result_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      datapath_seq_result_valid |-> datapath_seq_result.slot == due_slot_q[RESULT_DELAY-1]);

endmodule

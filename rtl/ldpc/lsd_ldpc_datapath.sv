// Datapath of one decoder core
//
// A read takes the APP row of one circulant, rotates it within Z, subtracts the old message and
// folds Q into the layer's state set while Q waits in the FIFO. After the layer's last read its
// record goes to the message memory, and each write adds R_new to Q, rotates the row back and
// writes the APP memory and the hard decisions. Per slot we keep the parity of the rows read and
// the hard decision changes written apart, and the write with iteration_last gives the result.
module lsd_ldpc_datapath
  import lsd_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Sequencer issues
    input logic         seq_datapath_read_valid,
    input read_issue_t  seq_datapath_read,
    input logic         seq_datapath_write_valid,
    input write_issue_t seq_datapath_write,

    // Result of an iteration
    output logic              datapath_seq_result_valid,
    output iteration_result_t datapath_seq_result,

    // Loads into an idle slot
    input logic                    core_datapath_load_valid,
    input logic                    core_datapath_load_slot,
    input logic     [COLUMN_W-1:0] core_datapath_load_column,
    input llr_row_t                core_datapath_load_row,

    // Hard decision read
    input  logic                     core_datapath_bits_slot,
    input  logic      [COLUMN_W-1:0] core_datapath_bits_column,
    output bit_rows_t                datapath_core_bits
);

  localparam int unsigned Q_FIFO_DEPTH = 128;
  localparam int unsigned FIFO_LEVEL_W = $clog2(Q_FIFO_DEPTH) + 1;
  localparam int unsigned SUM_W = APP_W + 1;

  typedef logic [Z_MAX-1:0][MSG_W-1:0] message_row_t;
  typedef logic [Z_MAX-1:0][POSITION_W-1:0] index_row_t;

  function automatic bit_row_t code_lanes(code_t code);
    bit_row_t lanes;
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      lanes[r] = r < code_z(code);
    end
    return lanes;
  endfunction

  // Read path
  logic read2_valid_q;
  read_issue_t read2_q;
  app_row_t app_read_row;
  app_row_t app_rotated;
  bit_row_t old_negative;
  message_row_t old_magnitude;

  logic read3_valid_q;
  read_issue_t read3_q;
  app_row_t app3_q;
  bit_row_t old_negative3_q;
  message_row_t old_magnitude3_q;
  app_row_t q_next;
  bit_row_t hard_next;

  logic read4_valid_q;
  read_issue_t read4_q;
  app_row_t q4_q;
  bit_row_t hard4_q;
  bit_row_t q4_signs;
  logic read4_fold;

  logic read5_valid_q;
  // The issue travels whole, and the last stages read only some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  read_issue_t read5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic layer_close;
  logic layer_odd;

  logic close6_valid_q;
  logic close6_slot_q;
  logic close6_iteration_last_q;
  logic close6_odd_q;

  // State sets
  message_row_t write_scaled_min1;
  message_row_t write_scaled_min2;
  index_row_t write_index;
  bit_row_t write_sign;
  message_row_t close_scaled_min1;
  message_row_t close_scaled_min2;
  index_row_t close_index;
  bit_row_t close_sign;
  bit_row_t close_parity;

  // Q FIFO
  logic fifo_push;
  logic fifo_pop;
  app_row_t fifo_row;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write path
  logic write2_valid_q;
  write_issue_t write2_q;
  logic [SHIFT_W-1:0] write_unshift;

  logic write3_valid_q;
  write_issue_t write3_q;
  logic [SHIFT_W-1:0] write3_unshift_q;

  logic write4_valid_q;
  write_issue_t write4_q;
  logic [SHIFT_W-1:0] write4_unshift_q;
  app_row_t app4;
  app_row_t app_unrotated;

  logic write5_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  write_issue_t write5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  app_row_t app5_q;
  logic update_write;

  logic write6_valid_q;
  logic write6_slot_q;
  logic write6_iteration_last_q;
  logic update_changed;

  // Iteration criterion
  logic [SLOTS_PER_CORE-1:0] read_odd_q;
  logic [SLOTS_PER_CORE-1:0] closed_odd_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS_PER_CORE-1:0] closed_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOTS_PER_CORE-1:0] write_changed_q;
  logic result_valid_q;
  iteration_result_t result_q;

  // Stage 1: APP, record and sign memories addressed
  lsd_ldpc_app_mem u_app_mem (
      .clk           (clk),
      .load_valid    (core_datapath_load_valid),
      .load_slot     (core_datapath_load_slot),
      .load_column   (core_datapath_load_column),
      .load_row      (core_datapath_load_row),
      .read_valid    (seq_datapath_read_valid),
      .read_slot     (seq_datapath_read.slot),
      .read_column   (seq_datapath_read.column),
      .read_row      (app_read_row),
      .update_valid  (update_write),
      .update_slot   (write5_q.slot),
      .update_column (write5_q.column),
      .update_row    (app5_q),
      .update_lanes  (code_lanes(write5_q.code)),
      .update_changed(update_changed),
      .bits_slot     (core_datapath_bits_slot),
      .bits_column   (core_datapath_bits_column),
      .bits_row      (datapath_core_bits)
  );

  lsd_ldpc_msg_mem u_msg_mem (
      .clk                (clk),
      .read_valid         (seq_datapath_read_valid),
      .read_slot          (seq_datapath_read.slot),
      .read_layer         (seq_datapath_read.layer),
      .read_edge          (seq_datapath_read.edge_index),
      .old_position       (read2_q.position),
      .old_first_iteration(read2_q.first_iteration),
      .old_negative       (old_negative),
      .old_magnitude      (old_magnitude),
      .record_valid       (layer_close),
      .record_slot        (read5_q.slot),
      .record_layer       (read5_q.layer),
      .record_scaled_min1 (close_scaled_min1),
      .record_scaled_min2 (close_scaled_min2),
      .record_index       (close_index),
      .record_sign        (close_sign),
      .sign_valid         (read4_fold),
      .sign_slot          (read4_q.slot),
      .sign_edge          (read4_q.edge_index),
      .sign_bits          (q4_signs)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read2_valid_q <= 1'b0;
    end else begin
      read2_valid_q <= seq_datapath_read_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_datapath_read_valid) begin
      read2_q <= seq_datapath_read;
    end
  end

  // Stage 2: rotation and R_old
  lsd_ldpc_shifter #(
      .WIDTH(APP_W)
  ) u_read_shifter (
      .length  (read2_q.code.length),
      .shift   (read2_q.shift),
      .data_in (app_read_row),
      .data_out(app_rotated)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read3_valid_q <= 1'b0;
    end else begin
      read3_valid_q <= read2_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (read2_valid_q) begin
      read3_q <= read2_q;
      app3_q <= app_rotated;
      old_negative3_q <= old_negative;
      old_magnitude3_q <= old_magnitude;
    end
  end

  // Stage 3: Q = sat(APP - R_old) and the hard decisions read
  always_comb begin
    bit_row_t lanes;

    lanes = code_lanes(read3_q.code);
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      logic signed [SUM_W-1:0] old_message;
      logic signed [SUM_W-1:0] difference;

      old_message = old_negative3_q[r] ? -SUM_W'(old_magnitude3_q[r]) : SUM_W'(old_magnitude3_q[r]);
      difference = SUM_W'(app3_q[r]) - old_message;
      if (!lanes[r]) begin
        q_next[r] = '0;
      end else if (difference > SUM_W'(APP_MAX)) begin
        q_next[r] = app_t'(APP_MAX);
      end else if (difference < -SUM_W'(APP_MAX)) begin
        q_next[r] = -app_t'(APP_MAX);
      end else begin
        q_next[r] = app_t'(difference);
      end
      hard_next[r] = lanes[r] && app3_q[r][APP_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read4_valid_q <= 1'b0;
    end else begin
      read4_valid_q <= read3_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (read3_valid_q) begin
      read4_q <= read3_q;
      q4_q <= q_next;
      hard4_q <= hard_next;
    end
  end

  // Stage 4: Q into the FIFO, the sign memory and the state set
  assign read4_fold = read4_valid_q;
  assign fifo_push  = read4_fold;

  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      q4_signs[r] = q4_q[r][APP_W-1];
    end
  end

  lsd_ldpc_cn u_cn (
      .clk              (clk),
      .update_valid     (read4_fold),
      .update_set       (read4_q.set),
      .update_first     (read4_q.first),
      .update_position  (read4_q.position),
      .update_q         (q4_q),
      .update_hard      (hard4_q),
      .write_set        (write2_q.set),
      .write_scaled_min1(write_scaled_min1),
      .write_scaled_min2(write_scaled_min2),
      .write_index      (write_index),
      .write_sign       (write_sign),
      .close_valid      (layer_close),
      .close_set        (read5_q.set),
      .close_scaled_min1(close_scaled_min1),
      .close_scaled_min2(close_scaled_min2),
      .close_index      (close_index),
      .close_sign       (close_sign),
      .close_parity     (close_parity)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read5_valid_q <= 1'b0;
    end else begin
      read5_valid_q <= read4_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (read4_valid_q) begin
      read5_q <= read4_q;
    end
  end

  // Stage 5: record of the layer and its parity
  assign layer_close = read5_valid_q && read5_q.last;
  assign layer_odd   = |(close_parity & code_lanes(read5_q.code));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close6_valid_q <= 1'b0;
    end else begin
      close6_valid_q <= layer_close && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (layer_close) begin
      close6_slot_q <= read5_q.slot;
      close6_iteration_last_q <= read5_q.iteration_last;
      close6_odd_q <= layer_odd;
    end
  end

  // Stage 6: parity of the iteration's rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_odd_q   <= '0;
      closed_odd_q <= '0;
    end else if (flush) begin
      read_odd_q   <= '0;
      closed_odd_q <= '0;
    end else if (close6_valid_q && close6_iteration_last_q) begin
      read_odd_q[close6_slot_q]   <= 1'b0;
      closed_odd_q[close6_slot_q] <= read_odd_q[close6_slot_q] || close6_odd_q;
    end else if (close6_valid_q) begin
      read_odd_q[close6_slot_q] <= read_odd_q[close6_slot_q] || close6_odd_q;
    end
  end

  // The write close takes the flag that the read close left, so a slot holds one at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= '0;
    end else if (flush) begin
      closed_valid_q <= '0;
    end else begin
      if (write6_valid_q && write6_iteration_last_q) begin
        closed_valid_q[write6_slot_q] <= 1'b0;
      end
      if (close6_valid_q && close6_iteration_last_q) begin
        closed_valid_q[close6_slot_q] <= 1'b1;
      end
    end
  end

  // Write stage 1: Q FIFO addressed
  assign fifo_pop = seq_datapath_write_valid;

  lsd_ldpc_q_fifo #(
      .DEPTH(Q_FIFO_DEPTH)
  ) u_q_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(fifo_push),
      .push_row  (q4_q),
      .pop_valid (fifo_pop),
      .pop_row   (fifo_row),
      .level     (fifo_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write2_valid_q <= 1'b0;
    end else begin
      write2_valid_q <= seq_datapath_write_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_datapath_write_valid) begin
      write2_q <= seq_datapath_write;
    end
  end

  // Write stage 2: Q FIFO data and R_new from the state set
  assign write_unshift = (write2_q.shift == '0) ? '0 : SHIFT_W'(code_z(
      write2_q.code
  )) - write2_q.shift;

  lsd_ldpc_update u_update (
      .clk                (clk),
      .message_enable     (write2_valid_q),
      .message_position   (write2_q.position),
      .message_scaled_min1(write_scaled_min1),
      .message_scaled_min2(write_scaled_min2),
      .message_index      (write_index),
      .message_sign       (write_sign),
      .message_fifo_q     (fifo_row),
      .app_enable         (write3_valid_q),
      .app_row            (app4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write3_valid_q <= 1'b0;
    end else begin
      write3_valid_q <= write2_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (write2_valid_q) begin
      write3_q <= write2_q;
      write3_unshift_q <= write_unshift;
    end
  end

  // Write stage 3: APP = sat(Q + R_new), in the update unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write4_valid_q <= 1'b0;
    end else begin
      write4_valid_q <= write3_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (write3_valid_q) begin
      write4_q <= write3_q;
      write4_unshift_q <= write3_unshift_q;
    end
  end

  // Write stage 4: rotation back
  lsd_ldpc_shifter #(
      .WIDTH(APP_W)
  ) u_write_shifter (
      .length  (write4_q.code.length),
      .shift   (write4_unshift_q),
      .data_in (app4),
      .data_out(app_unrotated)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write5_valid_q <= 1'b0;
    end else begin
      write5_valid_q <= write4_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (write4_valid_q) begin
      write5_q <= write4_q;
      app5_q   <= app_unrotated;
    end
  end

  // Write stage 5: APP memory and hard decisions written. A flush clears the valid bits at the end
  // of its cycle but lets the memory writes of that cycle go ahead, to keep it off their enables.
  // They only reach a slot that the flush stops, so an idle slot keeps its hard decisions.
  assign update_write = write5_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write6_valid_q <= 1'b0;
    end else begin
      write6_valid_q <= write5_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (write5_valid_q) begin
      write6_slot_q <= write5_q.slot;
      write6_iteration_last_q <= write5_q.iteration_last;
    end
  end

  // Write stage 6: hard decision changes of the iteration and its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_changed_q <= '0;
    end else if (flush) begin
      write_changed_q <= '0;
    end else if (write6_valid_q && write6_iteration_last_q) begin
      write_changed_q[write6_slot_q] <= 1'b0;
    end else if (write6_valid_q) begin
      write_changed_q[write6_slot_q] <= write_changed_q[write6_slot_q] || update_changed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= write6_valid_q && write6_iteration_last_q && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (write6_valid_q && write6_iteration_last_q) begin
      result_q.slot <= write6_slot_q;
      result_q.criterion <= !closed_odd_q[write6_slot_q] && !write_changed_q[write6_slot_q] &&
          !update_changed;
    end
  end

  // Stage 7: result, dropped in the cycle of a flush
  assign datapath_seq_result_valid = result_valid_q && !flush;
  assign datapath_seq_result = result_q;

endmodule

// Bound checker of lsd_ldpc_core: column hazards, write phases, state sets, slot ownership and
// the result and done times, all seen at the sequencer's issue registers and the core's ports
module lsd_ldpc_core_checker
  import lsd_ldpc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             input_core_load_valid,
    input logic                             input_core_load_slot,
    input logic              [COLUMN_W-1:0] input_core_load_column,
    input logic                             input_core_start_valid,
    input logic                             input_core_start_slot,
    input decode_cfg_t                      input_core_start_cfg,
    input logic                             core_dispatch_done_valid,
    input logic                             core_dispatch_done_slot,
    input decode_status_t                   core_dispatch_done_status,
    // The checks read only some fields of the issues and results
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             seq_datapath_read_valid,
    input read_issue_t                      seq_datapath_read,
    input logic                             seq_datapath_write_valid,
    input write_issue_t                     seq_datapath_write,
    input logic                             datapath_seq_result_valid,
    input iteration_result_t                datapath_seq_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SLOTS = SLOTS_PER_CORE;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned QUEUE_DEPTH = STATE_SETS + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned HOLDER_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned END_STAGES = WRITE_TO_DONE - 1;

  typedef struct packed {
    logic               slot;
    logic [SET_W-1:0]   set;
    logic               read_done;
    logic [CYCLE_W-1:0] last_read;
  } layer_entry_t;

  typedef struct packed {
    logic valid;
    logic slot;
  } iteration_end_t;

  logic [CYCLE_W-1:0] cycle;
  logic read_slot;
  logic [COLUMN_W-1:0] read_column;
  logic write_slot;
  logic [COLUMN_W-1:0] write_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + CYCLE_W'(1);
  end

  assign read_slot = seq_datapath_read.slot;
  assign read_column = seq_datapath_read.column;
  assign write_slot = seq_datapath_write.slot;
  assign write_column = seq_datapath_write.column;

  // Slot ownership, from the core's ports. A slot is idle from its done cycle on.
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] busy_now;
  decode_cfg_t [SLOTS-1:0] busy_cfg;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      busy_cfg <= '0;
      loaded <= '0;
    end else if (flush) begin
      busy   <= '0;
      loaded <= '0;
    end else begin
      if (core_dispatch_done_valid) busy[core_dispatch_done_slot] <= 1'b0;
      if (input_core_load_valid) loaded[input_core_load_slot][input_core_load_column] <= 1'b1;
      if (input_core_start_valid) begin
        busy[input_core_start_slot] <= 1'b1;
        busy_cfg[input_core_start_slot] <= input_core_start_cfg;
        loaded[input_core_start_slot] <= '0;
      end
    end
  end

  always_comb begin
    busy_now = busy;
    if (core_dispatch_done_valid) busy_now[core_dispatch_done_slot] = 1'b0;
  end

  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_core_start_valid && !flush |-> !busy_now[input_core_start_slot]);
  start_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_core_start_valid && !flush |-> &loaded[input_core_start_slot]);
  load_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_core_load_valid && !flush |-> !busy_now[input_core_load_slot]);
  load_column_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_core_load_valid |-> input_core_load_column < COLUMN_W'(BLOCK_COLUMNS));
  done_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dispatch_done_valid |-> busy[core_dispatch_done_slot]);
  read_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_read_valid |-> busy[read_slot] &&
      seq_datapath_read.code == busy_cfg[read_slot].code);
  write_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_write_valid |-> busy[write_slot] &&
      seq_datapath_write.code == busy_cfg[write_slot].code);
  done_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dispatch_done_valid |-> core_dispatch_done_status.iterations != '0 &&
      core_dispatch_done_status.iterations <= busy_cfg[core_dispatch_done_slot].limit &&
      (core_dispatch_done_status.iterations == busy_cfg[core_dispatch_done_slot].limit ||
       busy_cfg[core_dispatch_done_slot].early_stop && core_dispatch_done_status.criterion));

  // Columns: each read waits for the write of the read before it, WRITE_TO_READ cycles
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] read_open;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] written;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0][CYCLE_W-1:0] write_cycle;
  logic read_ready;

  always_comb begin
    read_ready = !read_open[read_slot][read_column] && (!written[read_slot][read_column] ||
        cycle - write_cycle[read_slot][read_column] >= CYCLE_W'(WRITE_TO_READ));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= '0;
      written <= '0;
      write_cycle <= '0;
    end else if (flush) begin
      read_open <= '0;
      written   <= '0;
    end else begin
      if (seq_datapath_write_valid) begin
        read_open[write_slot][write_column] <= 1'b0;
        written[write_slot][write_column] <= 1'b1;
        write_cycle[write_slot][write_column] <= cycle;
      end
      if (seq_datapath_read_valid) read_open[read_slot][read_column] <= 1'b1;
    end
  end

  read_not_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_datapath_read_valid |-> read_ready);
  write_after_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_write_valid |-> read_open[write_slot][write_column]);

  // Message records: a layer is read again only after its record of the last pass was written
  logic [SLOTS-1:0][MAX_LAYERS-1:0] layer_seen;
  logic [SLOTS-1:0][MAX_LAYERS-1:0][CYCLE_W-1:0] layer_last_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_seen <= '0;
      layer_last_read <= '0;
    end else if (flush) begin
      layer_seen <= '0;
    end else begin
      if (input_core_start_valid) layer_seen[input_core_start_slot] <= '0;
      if (seq_datapath_read_valid && seq_datapath_read.last) begin
        layer_seen[read_slot][seq_datapath_read.layer] <= 1'b1;
        layer_last_read[read_slot][seq_datapath_read.layer] <= cycle;
      end
    end
  end

  record_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_read_valid && seq_datapath_read.first &&
      layer_seen[read_slot][seq_datapath_read.layer] |->
      cycle - layer_last_read[read_slot][seq_datapath_read.layer] >=
      CYCLE_W'(READ_TO_WRITE + WRITE_TO_READ));

  // Layers in selection order, from the first read to the last write
  layer_entry_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [HOLDER_W-1:0] queue_count;
  logic [QUEUE_W-1:0] queue_last;
  logic reading;
  logic [POSITION_W-1:0] read_position;
  logic [STATE_SETS-1:0] held;
  logic write_ongoing;
  /* verilator lint_off UNUSEDSIGNAL */
  write_issue_t write_previous;
  /* verilator lint_on UNUSEDSIGNAL */
  layer_entry_t head_entry;
  logic read_pop;
  logic [HOLDER_W-1:0] holders;

  always_comb begin
    queue_last = queue_tail - QUEUE_W'(1);
    head_entry = queue[queue_head];
    read_pop = seq_datapath_write_valid && seq_datapath_write.last;
    holders = queue_count + HOLDER_W'(seq_datapath_read_valid && seq_datapath_read.first) -
        HOLDER_W'(read_pop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue <= '0;
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      reading <= 1'b0;
      read_position <= '0;
      held <= '0;
      write_ongoing <= 1'b0;
      write_previous <= '0;
    end else if (flush) begin
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      reading <= 1'b0;
      held <= '0;
      write_ongoing <= 1'b0;
    end else begin
      queue_count <= holders;
      if (read_pop) begin
        queue_head <= queue_head + QUEUE_W'(1);
        held[seq_datapath_write.set] <= 1'b0;
      end
      if (seq_datapath_read_valid) begin
        read_position <= seq_datapath_read.position;
        reading <= !seq_datapath_read.last;
        if (seq_datapath_read.first) begin
          queue[queue_tail].slot <= read_slot;
          queue[queue_tail].set <= seq_datapath_read.set;
          queue[queue_tail].read_done <= seq_datapath_read.last;
          queue[queue_tail].last_read <= cycle;
          queue_tail <= queue_tail + QUEUE_W'(1);
          held[seq_datapath_read.set] <= 1'b1;
        end else if (seq_datapath_read.last) begin
          queue[queue_last].read_done <= 1'b1;
          queue[queue_last].last_read <= cycle;
        end
      end
      write_ongoing <= seq_datapath_write_valid && !seq_datapath_write.last;
      if (seq_datapath_write_valid) write_previous <= seq_datapath_write;
    end
  end

  read_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_read_valid |-> (seq_datapath_read.first ? !reading && seq_datapath_read.position == '0 :
      reading && read_slot == queue[queue_last].slot &&
      seq_datapath_read.set == queue[queue_last].set &&
      seq_datapath_read.position == read_position + POSITION_W'(1)));
  set_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_read_valid && seq_datapath_read.first |->
      seq_datapath_read.set < SET_W'(STATE_SETS) && (!held[seq_datapath_read.set] ||
      read_pop && seq_datapath_write.set == seq_datapath_read.set));
  sets_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) holders <= HOLDER_W'(STATE_SETS));
  write_back_to_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ongoing |-> seq_datapath_write_valid && write_slot == write_previous.slot &&
      seq_datapath_write.set == write_previous.set &&
      seq_datapath_write.position == write_previous.position + POSITION_W'(1));
  write_phase_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_write_valid && !write_ongoing |-> seq_datapath_write.position == '0 &&
      queue_count != '0 && write_slot == head_entry.slot &&
      seq_datapath_write.set == head_entry.set && head_entry.read_done &&
      cycle - head_entry.last_read >= CYCLE_W'(READ_TO_WRITE));

  // Iteration results and done reports after the last write of an iteration
  iteration_end_t [END_STAGES:1] iteration_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_end <= '0;
    end else if (flush) begin
      iteration_end <= '0;
    end else begin
      iteration_end[1].valid <= seq_datapath_write_valid && seq_datapath_write.iteration_last;
      iteration_end[1].slot  <= write_slot;
      for (int unsigned k = 2; k <= END_STAGES; k++) iteration_end[k] <= iteration_end[k-1];
    end
  end

  iteration_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_datapath_write_valid && seq_datapath_write.iteration_last |-> seq_datapath_write.last);
  // The datapath drops a result in the cycle of a flush
  result_time_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      datapath_seq_result_valid == iteration_end[WRITE_TO_RESULT-1].valid);
  result_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      datapath_seq_result_valid |-> datapath_seq_result.slot ==
      iteration_end[WRITE_TO_RESULT-1].slot);
  done_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dispatch_done_valid |-> iteration_end[END_STAGES].valid &&
      core_dispatch_done_slot == iteration_end[END_STAGES].slot);

endmodule

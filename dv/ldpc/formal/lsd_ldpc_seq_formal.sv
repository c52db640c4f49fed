// Proof wrapper of the sequencer: column hazards, write phases and state sets, seen at its issue
// registers, for any valid code, limit, start, flush and iteration result. The second half holds
// the lemmas that make the proof inductive: they tie the sequencer's registers to a record of
// what it has issued, with the code table looked up for every circulant a set has read.
module lsd_ldpc_seq_formal
  import lsd_ldpc_pkg::*;
#(
    // Largest layer weight of the code table that is compiled in
    parameter int unsigned TABLE_WEIGHT = MAX_WEIGHT
) (
    input logic              clk,
    input logic              flush,
    input logic              start_valid,
    input logic              start_slot,
    input decode_cfg_t       start_cfg,
    input logic              result_valid,
    input iteration_result_t result
);

  localparam int unsigned SLOTS = SLOTS_PER_CORE;
  localparam int unsigned COOL_W = $clog2(WRITE_TO_READ);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned HOLDER_W = 3;
  localparam int unsigned WEIGHT_W = POSITION_W + 1;
  localparam int unsigned AGE_W = $clog2(READ_TO_WRITE + 1);

  typedef struct packed {
    logic [EDGE_W-1:0]     edge_index;
    logic [COLUMN_W-1:0]   column;
    logic [SHIFT_W-1:0]    shift;
    logic [LAYER_W-1:0]    layer;
    logic [POSITION_W-1:0] position;
    logic                  layer_last;
    logic                  code_last;
  } circulant_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // A simulation of this wrapper checks while the clock is low, after the inputs have settled
  logic check;

`ifdef LSD_FORMAL_SIM
  assign check = rst_n && !clk;
`else
  assign check = rst_n;
`endif

  logic read_valid;
  read_issue_t read;
  logic write_valid;
  write_issue_t write;
  logic done_valid;
  logic done_slot;
  decode_status_t done_status;

  lsd_ldpc_seq dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .core_seq_start_valid     (start_valid),
      .core_seq_start_slot      (start_slot),
      .core_seq_start_cfg       (start_cfg),
      .seq_datapath_read_valid  (read_valid),
      .seq_datapath_read        (read),
      .seq_datapath_write_valid (write_valid),
      .seq_datapath_write       (write),
      .datapath_seq_result_valid(result_valid),
      .datapath_seq_result      (result),
      .seq_core_done_valid      (done_valid),
      .seq_core_done_slot       (done_slot),
      .seq_core_done_status     (done_status)
  );

  // Starts of an idle slot with a valid code and limit
  logic [SLOTS-1:0] busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy <= '0;
    end else begin
      if (done_valid) busy[done_slot] <= 1'b0;
      if (start_valid) busy[start_slot] <= 1'b1;
    end
  end

  always_comb begin
    if (check && start_valid) begin
      assume (!busy[start_slot] || done_valid && done_slot == start_slot);
      assume (start_cfg.code.length != LENGTH_RESERVED);
      assume (start_cfg.limit != '0);
    end
  end

  // Record of the issues. Each register has its next value, which counts the issue registers
  // of this cycle, so it can be compared with the sequencer's own registers.
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] open;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0][COOL_W-1:0] cool;
  logic [STATE_SETS-1:0] held;
  logic [STATE_SETS-1:0] set_slot;
  code_t [STATE_SETS-1:0] set_code;
  logic [STATE_SETS-1:0][EDGE_W-1:0] set_first;
  logic [STATE_SETS-1:0][WEIGHT_W-1:0] set_reads;
  logic [STATE_SETS-1:0][WEIGHT_W-1:0] set_writes;
  logic [STATE_SETS-1:0] set_done;
  logic [STATE_SETS-1:0][AGE_W-1:0] set_age;
  logic [QUEUE_DEPTH-1:0][SET_W-1:0] queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [HOLDER_W-1:0] queue_count;
  logic write_ongoing;
  write_issue_t write_previous;

  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] open_next;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0][COOL_W-1:0] cool_next;
  logic [STATE_SETS-1:0] held_next;
  logic [STATE_SETS-1:0] set_slot_next;
  code_t [STATE_SETS-1:0] set_code_next;
  logic [STATE_SETS-1:0][EDGE_W-1:0] set_first_next;
  logic [STATE_SETS-1:0][WEIGHT_W-1:0] set_reads_next;
  logic [STATE_SETS-1:0][WEIGHT_W-1:0] set_writes_next;
  logic [STATE_SETS-1:0] set_done_next;
  logic [STATE_SETS-1:0][AGE_W-1:0] set_age_next;
  logic [QUEUE_DEPTH-1:0][SET_W-1:0] queue_next;
  logic [QUEUE_W-1:0] queue_head_next;
  logic [QUEUE_W-1:0] queue_tail_next;
  logic [HOLDER_W-1:0] queue_count_next;
  logic write_ongoing_next;
  write_issue_t write_previous_next;

  logic read_push;
  logic write_pop;

  always_comb begin
    read_push = read_valid && read.first;
    write_pop = write_valid && write.last;
    open_next = open;
    cool_next = cool;
    held_next = held;
    set_slot_next = set_slot;
    set_code_next = set_code;
    set_first_next = set_first;
    set_reads_next = set_reads;
    set_writes_next = set_writes;
    set_done_next = set_done;
    for (int unsigned k = 0; k < STATE_SETS; k++) begin
      set_age_next[k] = set_age[k];
      if (set_done[k] && set_age[k] != AGE_W'(READ_TO_WRITE))
        set_age_next[k] = set_age[k] + AGE_W'(1);
    end
    queue_next = queue;
    queue_head_next = queue_head;
    queue_tail_next = queue_tail;
    queue_count_next = queue_count + HOLDER_W'(read_push) - HOLDER_W'(write_pop);
    write_ongoing_next = write_valid && !write.last;
    write_previous_next = write_valid ? write : write_previous;

    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) begin
        if (cool[s][c] != '0) cool_next[s][c] = cool[s][c] - COOL_W'(1);
      end
    end

    if (write_valid) begin
      open_next[write.slot][write.column] = 1'b0;
      cool_next[write.slot][write.column] = COOL_W'(WRITE_TO_READ - 1);
      set_writes_next[write.set] = set_writes[write.set] + WEIGHT_W'(1);
    end
    if (write_pop) begin
      held_next[write.set] = 1'b0;
      queue_head_next = queue_head + QUEUE_W'(1);
    end

    if (read_valid) begin
      open_next[read.slot][read.column] = 1'b1;
      set_done_next[read.set] = read.last;
      set_age_next[read.set] = AGE_W'(read.last);
      if (read.first) begin
        held_next[read.set] = 1'b1;
        set_slot_next[read.set] = read.slot;
        set_code_next[read.set] = read.code;
        set_first_next[read.set] = read.edge_index;
        set_reads_next[read.set] = WEIGHT_W'(1);
        set_writes_next[read.set] = '0;
        queue_next[queue_tail] = read.set;
        queue_tail_next = queue_tail + QUEUE_W'(1);
      end else begin
        set_reads_next[read.set] = set_reads[read.set] + WEIGHT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open <= '0;
      cool <= '0;
      held <= '0;
      set_slot <= '0;
      set_code <= '0;
      set_first <= '0;
      set_reads <= '0;
      set_writes <= '0;
      set_done <= '0;
      set_age <= '0;
      queue <= '0;
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      write_ongoing <= 1'b0;
      write_previous <= '0;
    end else begin
      open <= open_next;
      cool <= cool_next;
      held <= held_next;
      set_slot <= set_slot_next;
      set_code <= set_code_next;
      set_first <= set_first_next;
      set_reads <= set_reads_next;
      set_writes <= set_writes_next;
      set_done <= set_done_next;
      set_age <= set_age_next;
      queue <= queue_next;
      queue_head <= queue_head_next;
      queue_tail <= queue_tail_next;
      queue_count <= queue_count_next;
      write_ongoing <= write_ongoing_next;
      write_previous <= write_previous_next;
    end
  end

  // Properties, each with a concurrent twin in the core checker
  always_comb begin
    if (check) begin
      if (read_valid) begin
        read_not_pending :
        assert (!open[read.slot][read.column] && cool[read.slot][read.column] == '0);
      end
      if (write_valid) begin
        write_after_read : assert (open[write.slot][write.column]);
      end
      if (write_ongoing) begin
        write_back_to_back :
        assert (write_valid && write.slot == write_previous.slot &&
                write.set == write_previous.set &&
                write.position == write_previous.position + POSITION_W'(1));
      end
      if (write_valid && !write_ongoing) begin
        write_phase_order :
        assert (write.position == '0 && queue_count != '0 && write.set == queue[queue_head] &&
                set_done[write.set] && set_age[write.set] == AGE_W'(READ_TO_WRITE));
      end
      if (read_push) begin
        set_free :
        assert (read.set < SET_W'(STATE_SETS) &&
                (!held[read.set] || write_pop && write.set == read.set));
      end
      sets_bound : assert (queue_count_next <= HOLDER_W'(STATE_SETS));
    end
  end

  // Situations the proof must reach
  logic write_ended;
  logic [SLOTS-1:0] slot_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ended  <= 1'b0;
      slot_written <= '0;
    end else begin
      write_ended <= write_valid && write.last;
      if (write_valid) slot_written[write.slot] <= 1'b1;
    end
  end

  // The three-state-set stall never binds with the full code table, and its bounded run ends
  // before the first early-termination result
  always_comb begin
    if (check) begin
      pending_stall : cover (dut.read_want && dut.slot_pending_hit[dut.read_slot]);
      phases_back_to_back : cover (write_valid && write.position == '0 && write_ended);
      both_slots_written : cover (write_valid && write.position == '0 && slot_written[!write.slot]);
`ifndef LSD_FORMAL_FULL_TABLE
      sets_stall :
      cover (dut.read_want && dut.read_first && dut.sets_full &&
             !dut.slot_pending_hit[dut.read_slot]);
      early_stop_wait : cover (dut.result_wake);
      early_stop_done : cover (done_valid && done_status.criterion);
`endif
    end
  end

  // Bounded runs leave the lemmas out, because they need no induction and the lemmas would take
  // most of their solver time
`ifndef LSD_FORMAL_BOUNDED

  // Code table of every circulant that a set has read, and of the sequencer's own lookahead
  circulant_t [STATE_SETS-1:0][TABLE_WEIGHT-1:0] table_set;
  circulant_t [SLOTS-1:0] table_slot;
  circulant_t table_write;

  for (genvar k = 0; k < STATE_SETS; k++) begin : g_set_table
    for (genvar p = 0; p < TABLE_WEIGHT; p++) begin : g_position
      lsd_ldpc_code_rom u_rom (
          .code_index(set_code_next[k]),
          .edge_index(set_first_next[k] + EDGE_W'(p)),
          .column    (table_set[k][p].column),
          .shift     (table_set[k][p].shift),
          .layer     (table_set[k][p].layer),
          .position  (table_set[k][p].position),
          .layer_last(table_set[k][p].layer_last),
          .code_last (table_set[k][p].code_last)
      );
      assign table_set[k][p].edge_index = set_first_next[k] + EDGE_W'(p);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_table
    lsd_ldpc_code_rom u_rom (
        .code_index(dut.slot_cfg_q[s].code),
        .edge_index(dut.slot_next_q[s].edge_index),
        .column    (table_slot[s].column),
        .shift     (table_slot[s].shift),
        .layer     (table_slot[s].layer),
        .position  (table_slot[s].position),
        .layer_last(table_slot[s].layer_last),
        .code_last (table_slot[s].code_last)
    );
    assign table_slot[s].edge_index = dut.slot_next_q[s].edge_index;
  end

  lsd_ldpc_code_rom u_write_rom (
      .code_index(dut.write_head.code),
      .edge_index(dut.write_next_q.edge_index),
      .column    (table_write.column),
      .shift     (table_write.shift),
      .layer     (table_write.layer),
      .position  (table_write.position),
      .layer_last(table_write.layer_last),
      .code_last (table_write.code_last)
  );
  assign table_write.edge_index = dut.write_next_q.edge_index;

  // Table entries of the issue registers
  circulant_t table_read;
  circulant_t table_written;

  lsd_ldpc_code_rom u_read_rom (
      .code_index(read.code),
      .edge_index(read.edge_index),
      .column    (table_read.column),
      .shift     (table_read.shift),
      .layer     (table_read.layer),
      .position  (table_read.position),
      .layer_last(table_read.layer_last),
      .code_last (table_read.code_last)
  );
  assign table_read.edge_index = read.edge_index;

  lsd_ldpc_code_rom u_written_rom (
      .code_index(set_code[write.set]),
      .edge_index(set_first[write.set] + EDGE_W'(write.position)),
      .column    (table_written.column),
      .shift     (table_written.shift),
      .layer     (table_written.layer),
      .position  (table_written.position),
      .layer_last(table_written.layer_last),
      .code_last (table_written.code_last)
  );
  assign table_written.edge_index = set_first[write.set] + EDGE_W'(write.position);

  // Lemmas
  logic [HOLDER_W-1:0] held_count;
  logic [SET_W-1:0] reading_set;
  logic reading_slot;
  logic layer_open;
  logic [SET_W-1:0] write_set;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] open_expected;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0][COOL_W-1:0] cool_expected;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] cool_busy;

  function automatic logic [SET_W-1:0] ring(input logic [SET_W-1:0] base, input int unsigned step);
    logic [SET_W:0] sum;
    sum = {1'b0, base} + (SET_W + 1)'(step);
    if (sum >= (SET_W + 1)'(STATE_SETS)) sum -= (SET_W + 1)'(STATE_SETS);
    if (sum >= (SET_W + 1)'(STATE_SETS)) sum -= (SET_W + 1)'(STATE_SETS);
    return sum[SET_W-1:0];
  endfunction

  // Distance of a set from the one that writes next, in selection order
  function automatic logic [SET_W-1:0] ring_distance(input logic [SET_W-1:0] base,
                                                     input logic [SET_W-1:0] set);
    return (set >= base) ? set - base : set + SET_W'(STATE_SETS) - base;
  endfunction

  // A table entry outside every code reads as zero, and no real entry is zero
  function automatic logic entry_real(input circulant_t entry);
    return {entry.column, entry.shift, entry.layer, entry.position, entry.layer_last,
            entry.code_last} != '0;
  endfunction

  always_comb begin
    held_count = '0;
    for (int unsigned k = 0; k < STATE_SETS; k++) held_count += HOLDER_W'(held_next[k]);
    reading_set = dut.reading_set_q;
    reading_slot = dut.reading_slot_q;
    layer_open = dut.reading_q && !dut.reading_first_q;
    write_set = dut.write_set_q;

    open_expected = '0;
    for (int unsigned k = 0; k < STATE_SETS; k++) begin
      for (int unsigned p = 0; p < TABLE_WEIGHT; p++) begin
        if (held_next[k] && WEIGHT_W'(p) >= set_writes_next[k] && WEIGHT_W'(p) < set_reads_next[k]) begin
          open_expected[set_slot_next[k]][table_set[k][p].column] = 1'b1;
        end
      end
    end

    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) cool_busy[s][c] = cool_next[s][c] != '0;
    end

    cool_expected = '0;
    if (write_valid) cool_expected[write.slot][write.column] = COOL_W'(WRITE_TO_READ - 1);
    for (int unsigned j = 2; j <= WRITE_TO_READ - 1; j++) begin
      if (dut.release_q[j].valid) begin
        cool_expected[dut.release_q[j].slot][dut.release_q[j].column] = COOL_W'(WRITE_TO_READ - j);
      end
    end
  end

  always_comb begin
    if (check) begin
      // Pending columns and their release
      pending_matches : assert (dut.slot_pending_q == (open_next | cool_busy));
      open_matches : assert (open_next == open_expected);
      cool_matches : assert (cool_next == cool_expected);
      open_cool_apart : assert ((open_next & cool_busy) == '0);
      for (int unsigned j = 2; j <= WRITE_TO_READ - 1; j++) begin
        if (dut.release_q[j].valid) begin
          assert (dut.release_q[j].column < COLUMN_W'(BLOCK_COLUMNS));
          assert (!write_valid || write.slot != dut.release_q[j].slot ||
                  write.column != dut.release_q[j].column);
          for (int unsigned i = 2; i < j; i++) begin
            assert (!dut.release_q[i].valid || dut.release_q[i].slot != dut.release_q[j].slot ||
                    dut.release_q[i].column != dut.release_q[j].column);
          end
        end
      end

      // Issue registers against the record before them
      if (write_valid) begin
        assert (write.set < SET_W'(STATE_SETS) && held[write.set] && set_done[write.set]);
        assert (write.slot == set_slot[write.set] && write.code == set_code[write.set]);
        assert (WEIGHT_W'(write.position) == set_writes[write.set]);
        assert (write.column == table_written.column && write.shift == table_written.shift);
        assert (write.last == (WEIGHT_W'(write.position) + WEIGHT_W'(1) == set_reads[write.set]));
        assert (write.iteration_last == (write.last && table_written.code_last));
      end
      if (read_valid) begin
        assert (read.set < SET_W'(STATE_SETS) && read.code.length != LENGTH_RESERVED);
        assert (read.column == table_read.column && read.shift == table_read.shift &&
                read.layer == table_read.layer && read.position == table_read.position &&
                read.last == table_read.layer_last &&
                read.iteration_last == table_read.code_last && entry_real(
            table_read
        ));
        assert (read.first == (read.position == '0));
        if (!read.first) begin
          assert (held[read.set] && !set_done[read.set] && read.slot == set_slot[read.set] &&
                  read.code == set_code[read.set] &&
                  WEIGHT_W'(read.position) == set_reads[read.set] &&
                  read.edge_index == set_first[read.set] + EDGE_W'(set_reads[read.set]));
        end
        assert (dut.slot_active_q[read.slot]);
      end

      // State sets in a ring from the oldest, which writes next
      assert (dut.set_held_q == held_next);
      assert (dut.alloc_set_q == ring(write_set, int'(held_count)));
      assert (write_set < SET_W'(STATE_SETS) && dut.alloc_set_q < SET_W'(STATE_SETS));
      assert (queue_count_next == held_count);
      assert (queue_tail_next == queue_head_next + QUEUE_W'(queue_count_next));
      for (int unsigned k = 0; k < STATE_SETS; k++) begin
        assert (held_next[ring(write_set, k)] == (HOLDER_W'(k) < held_count));
        assert (HOLDER_W'(k) >= held_count || queue_next[queue_head_next+QUEUE_W'(k)] == ring(
            write_set, k
        ));
      end

      // Every held set: its record, its table entries and its counts
      for (int unsigned k = 0; k < STATE_SETS; k++) begin
        if (held_next[k]) begin
          assert (dut.set_record_q[k].slot == set_slot_next[k]);
          assert (dut.set_record_q[k].code == set_code_next[k]);
          assert (set_code_next[k].length != LENGTH_RESERVED);
          assert (dut.set_record_q[k].first == table_set[k][0]);
          assert (table_set[k][0].position == '0);
          assert (dut.set_record_q[k].read_done == set_done_next[k]);
          assert (dut.set_record_q[k].age == set_age_next[k]);
          assert (set_done_next[k] || set_age_next[k] == '0);
          assert (set_writes_next[k] <= set_reads_next[k] && set_reads_next[k] != '0 &&
                           set_reads_next[k] <= WEIGHT_W'(TABLE_WEIGHT));
          assert (set_writes_next[k] == '0 || set_done_next[k]);
          assert (set_writes_next[k] == '0 || SET_W'(k) == write_set);
          assert (dut.slot_active_q[set_slot_next[k]]);
          if (!set_done_next[k]) begin
            assert (layer_open && reading_set == SET_W'(k));
          end
          if (set_done_next[k] &&
              (dut.set_record_q[k].final_iteration || dut.set_record_q[k].early_check)) begin
            assert (dut.slot_waiting_q[set_slot_next[k]] || !dut.slot_reads_left_q[set_slot_next[k]]);
            assert (!dut.set_record_q[k].final_iteration || !dut.slot_reads_left_q[set_slot_next[k]]);
            for (int unsigned p = 0; p < TABLE_WEIGHT; p++) begin
              if (WEIGHT_W'(p + 1) == set_reads_next[k]) assert (table_set[k][p].code_last);
            end
            for (int unsigned m = 0; m < STATE_SETS; m++) begin
              if (m != k && held_next[m] && set_slot_next[m] == set_slot_next[k]) begin
                assert (ring_distance(write_set, SET_W'(m)) < ring_distance(write_set, SET_W'(k)));
              end
            end
          end
          for (int unsigned p = 0; p < TABLE_WEIGHT; p++) begin
            if (WEIGHT_W'(p) < set_reads_next[k]) begin
              assert (entry_real(table_set[k][p]));
              assert (table_set[k][p].position == POSITION_W'(p));
              assert (table_set[k][p].layer_last == (set_done_next[k] &&
                                                     WEIGHT_W'(p + 1) == set_reads_next[k]));
            end
          end
        end
      end

      // Columns left to write are distinct within a slot
      for (int unsigned k = 0; k < STATE_SETS; k++) begin
        for (int unsigned p = 0; p < TABLE_WEIGHT; p++) begin
          for (int unsigned m = 0; m < STATE_SETS; m++) begin
            for (int unsigned q = 0; q < TABLE_WEIGHT; q++) begin
              if ((m > k || m == k && q > p) && held_next[k] && held_next[m] &&
                  set_slot_next[k] == set_slot_next[m] &&
                  WEIGHT_W'(p) >= set_writes_next[k] && WEIGHT_W'(p) < set_reads_next[k] &&
                  WEIGHT_W'(q) >= set_writes_next[m] && WEIGHT_W'(q) < set_reads_next[m]) begin
                assert (table_set[k][p].column != table_set[m][q].column);
              end
            end
          end
        end
      end

      // The layer being read
      if (layer_open) begin
        assert (reading_set < SET_W'(STATE_SETS));
        assert (reading_set == ring(write_set, int'(held_count) - 1));
        assert (held_next[reading_set] && !set_done_next[reading_set]);
        assert (set_slot_next[reading_set] == reading_slot);
        assert (set_code_next[reading_set] == dut.slot_cfg_q[reading_slot].code);
        assert (dut.slot_next_q[reading_slot].edge_index ==
                set_first_next[reading_set] + EDGE_W'(set_reads_next[reading_set]));
      end
      if (dut.reading_q) begin
        assert (dut.slot_active_q[reading_slot] && dut.slot_reads_left_q[reading_slot] &&
                !dut.slot_waiting_q[reading_slot]);
      end

      // Each active slot's next read is the table entry of its edge
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (dut.slot_active_q[s]) begin
          assert (dut.slot_cfg_q[s].code.length != LENGTH_RESERVED);
          assert (dut.slot_next_q[s] == table_slot[s]);
          assert (entry_real(table_slot[s]));
          assert (dut.slot_after_q[s] == (dut.slot_next_q[s].code_last ? '0 :
                                          dut.slot_next_q[s].edge_index + EDGE_W'(1)));
          if (!(layer_open && reading_slot == 1'(s))) begin
            assert (dut.slot_next_q[s].position == '0);
          end
        end else begin
          assert (dut.slot_pending_q[s] == '0);
        end
        assert (busy[s] == (dut.slot_active_q[s] || done_valid && done_slot == 1'(s)));
      end

      // The write phase in progress
      assert (write_ongoing_next == dut.writing_q);
      if (dut.writing_q) begin
        assert (held_next[write_set] && set_done_next[write_set]);
        assert (dut.write_next_q == table_write);
        assert (dut.write_next_q.edge_index ==
                set_first_next[write_set] + EDGE_W'(set_writes_next[write_set]));
        assert (set_writes_next[write_set] != '0 &&
                set_writes_next[write_set] < set_reads_next[write_set]);
        assert (dut.write_after_q == dut.write_next_q.edge_index + EDGE_W'(1));
        assert (write_previous_next.set == write_set &&
                write_previous_next.slot == set_slot_next[write_set] &&
                write_previous_next.position + POSITION_W'(1) == dut.write_next_q.position);
      end else begin
        assert (!held_next[write_set] || set_writes_next[write_set] == '0);
      end
      if (!dut.writing_q && held_next[write_set] && set_done_next[write_set]) begin
        assert (dut.write_after_q == set_first_next[write_set] + EDGE_W'(1));
      end

      // Iteration ends on their way to the result
      if (done_valid) assert (!dut.slot_active_q[done_slot]);
      for (int unsigned j = 1; j <= WRITE_TO_RESULT; j++) begin
        if (dut.event_q[j].valid && (dut.event_q[j].final_iteration || dut.event_q[j].early_check)) begin
          assert (dut.slot_active_q[dut.event_q[j].slot] &&
                  (dut.slot_waiting_q[dut.event_q[j].slot] ||
                   !dut.slot_reads_left_q[dut.event_q[j].slot]) &&
                  !(dut.reading_q && reading_slot == dut.event_q[j].slot));
          for (int unsigned k = 0; k < STATE_SETS; k++) begin
            assert (!held_next[k] || set_slot_next[k] != dut.event_q[j].slot);
          end
          for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) begin
            assert (cool_next[dut.event_q[j].slot][c] == '0 ||
                    int'(cool_next[dut.event_q[j].slot][c]) + j <= WRITE_TO_READ);
          end
          for (int unsigned i = 1; i <= WRITE_TO_RESULT; i++) begin
            if (i != j) begin
              assert (!dut.event_q[i].valid || dut.event_q[i].slot != dut.event_q[j].slot ||
                      !(dut.event_q[i].final_iteration || dut.event_q[i].early_check));
            end
          end
        end
      end
    end
  end

`endif

endmodule

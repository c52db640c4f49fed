// Layer sequencer of one core. It selects the layers of its two slots alternately, issues one
// read and one write a cycle, and keeps per slot a pending bit for every block column from the
// read of a column until its write has reached the APP memory. Layers take the three state sets
// in selection order and write in the same order, so the sets and the write queue are one ring.
// Every decision is taken from registers: each slot holds its next read and the code ROM looks
// up the read after it, so the stall path is a column mux into the pending bits.
module lsd_ldpc_seq
  import lsd_ldpc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              core_seq_start_valid,
    input  logic              core_seq_start_slot,
    input  decode_cfg_t       core_seq_start_cfg,
    output logic              seq_datapath_read_valid,
    output read_issue_t       seq_datapath_read,
    output logic              seq_datapath_write_valid,
    output write_issue_t      seq_datapath_write,
    input  logic              datapath_seq_result_valid,
    input  iteration_result_t datapath_seq_result,
    output logic              seq_core_done_valid,
    output logic              seq_core_done_slot,
    output decode_status_t    seq_core_done_status
);

  localparam int unsigned SLOTS = SLOTS_PER_CORE;
  localparam int unsigned AGE_W = $clog2(READ_TO_WRITE + 1);
  localparam int unsigned RELEASE_STAGES = WRITE_TO_READ - 1;
  localparam int unsigned RESULT_STAGES = WRITE_TO_RESULT;
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(READ_TO_WRITE);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(STATE_SETS - 1);

  // The write issue register is the first release stage and the done register follows the
  // result stage
  if (WRITE_TO_READ < 3 || WRITE_TO_DONE != WRITE_TO_RESULT + 1 || READ_TO_WRITE < 1) begin : g_bad
    $error("sequencer: unsupported schedule constants");
  end

  typedef struct packed {
    logic [EDGE_W-1:0]     edge_index;
    logic [COLUMN_W-1:0]   column;
    logic [SHIFT_W-1:0]    shift;
    logic [LAYER_W-1:0]    layer;
    logic [POSITION_W-1:0] position;
    logic                  layer_last;
    logic                  code_last;
  } circulant_t;

  typedef struct packed {
    logic             slot;
    code_t            code;
    circulant_t       first;
    logic             read_done;
    logic [AGE_W-1:0] age;
    logic             final_iteration;
    logic             early_check;
  } set_record_t;

  typedef struct packed {
    logic                valid;
    logic                slot;
    logic [COLUMN_W-1:0] column;
  } release_t;

  typedef struct packed {
    logic valid;
    logic slot;
    logic final_iteration;
    logic early_check;
  } result_event_t;

  function automatic logic [SET_W-1:0] set_after(input logic [SET_W-1:0] set);
    return (set == LAST_SET) ? '0 : set + SET_W'(1);
  endfunction

  // Slot state
  logic [SLOTS-1:0] slot_active_q;
  logic [SLOTS-1:0] slot_reads_left_q;
  logic [SLOTS-1:0] slot_waiting_q;
  decode_cfg_t [SLOTS-1:0] slot_cfg_q;
  logic [SLOTS-1:0][ITER_W-1:0] slot_iteration_q;
  circulant_t [SLOTS-1:0] slot_next_q;
  logic [SLOTS-1:0][EDGE_W-1:0] slot_after_q;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] slot_pending_q;
  circulant_t [SLOTS-1:0] slot_rom;
  logic [SLOTS-1:0] slot_eligible;
  logic [SLOTS-1:0] slot_pending_hit;
  logic [SLOTS-1:0] slot_start;
  logic [SLOTS-1:0] slot_read;
  logic [SLOTS-1:0] slot_wake;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] slot_set_mask;
  logic [SLOTS-1:0][BLOCK_COLUMNS-1:0] slot_clear_mask;
  circulant_t start_rom;

  // Layer being read
  logic reading_q;
  logic reading_slot_q;
  logic reading_first_q;
  logic [SET_W-1:0] reading_set_q;
  logic last_slot_q;

  // State sets and write phases
  set_record_t [STATE_SETS-1:0] set_record_q;
  logic [STATE_SETS-1:0] set_held_q;
  logic [SET_W-1:0] alloc_set_q;
  logic [SET_W-1:0] write_set_q;
  logic writing_q;
  circulant_t write_next_q;
  logic [EDGE_W-1:0] write_after_q;
  circulant_t write_rom;

  // Release and result stages after the write issue register
  release_t [RELEASE_STAGES:2] release_q;
  release_t release_now;
  result_event_t [RESULT_STAGES:1] event_q;
  result_event_t event_now;

  // Read decision
  logic select_other;
  logic select_same;
  logic select_slot;
  logic read_want;
  logic read_slot;
  logic read_first;
  logic sets_full;
  logic read_go;
  logic [SET_W-1:0] read_set;
  circulant_t read_circulant;
  logic read_final;

  // Write decision
  set_record_t write_head;
  logic [EDGE_W-1:0] write_following_edge;
  logic write_head_held;
  logic write_head_ready;
  logic write_go;
  logic write_release;
  // The edge and layer of a write are not issued
  /* verilator lint_off UNUSEDSIGNAL */
  circulant_t write_circulant;
  /* verilator lint_on UNUSEDSIGNAL */

  // Result
  logic result_criterion;
  logic result_done;
  logic result_wake;

  // Code tables
  lsd_ldpc_code_rom u_start_rom (
      .code_index(core_seq_start_cfg.code),
      .edge_index('0),
      .column    (start_rom.column),
      .shift     (start_rom.shift),
      .layer     (start_rom.layer),
      .position  (start_rom.position),
      .layer_last(start_rom.layer_last),
      .code_last (start_rom.code_last)
  );
  assign start_rom.edge_index = '0;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_rom
    lsd_ldpc_code_rom u_rom (
        .code_index(slot_cfg_q[s].code),
        .edge_index(slot_after_q[s]),
        .column    (slot_rom[s].column),
        .shift     (slot_rom[s].shift),
        .layer     (slot_rom[s].layer),
        .position  (slot_rom[s].position),
        .layer_last(slot_rom[s].layer_last),
        .code_last (slot_rom[s].code_last)
    );
    assign slot_rom[s].edge_index = slot_after_q[s];
  end

  lsd_ldpc_code_rom u_write_rom (
      .code_index(write_head.code),
      .edge_index(write_after_q),
      .column    (write_rom.column),
      .shift     (write_rom.shift),
      .layer     (write_rom.layer),
      .position  (write_rom.position),
      .layer_last(write_rom.layer_last),
      .code_last (write_rom.code_last)
  );
  assign write_rom.edge_index = write_after_q;

  // Write decision
  always_comb begin
    write_head = '0;
    write_following_edge = '0;
    write_head_held = 1'b0;
    for (int unsigned k = 0; k < STATE_SETS; k++) begin
      if (write_set_q == SET_W'(k)) begin
        write_head = set_record_q[k];
        write_head_held = set_held_q[k];
      end
      if (set_after(write_set_q) == SET_W'(k))
        write_following_edge = set_record_q[k].first.edge_index;
    end
    write_head_ready = write_head_held && write_head.read_done && write_head.age == AGE_READY;
    write_go = writing_q || write_head_ready;
    write_circulant = writing_q ? write_next_q : write_head.first;
    write_release = write_go && write_circulant.layer_last;
  end

  // Read decision. The last write of a layer frees its set for a first read in the same cycle.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_eligible[s] = slot_active_q[s] && slot_reads_left_q[s] && !slot_waiting_q[s];
      slot_pending_hit[s] = 1'b0;
      for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) begin
        if (slot_next_q[s].column == COLUMN_W'(c)) slot_pending_hit[s] = slot_pending_q[s][c];
      end
    end
    select_other = slot_eligible[!last_slot_q];
    select_same = slot_eligible[last_slot_q];
    select_slot = select_other ? !last_slot_q : last_slot_q;
    read_want = reading_q || select_other || select_same;
    read_slot = reading_q ? reading_slot_q : select_slot;
    read_first = !reading_q || reading_first_q;
    sets_full = (&set_held_q) && !write_release;
    read_go = read_want && !slot_pending_hit[read_slot] && !(read_first && sets_full);
    read_set = read_first ? alloc_set_q : reading_set_q;
    read_circulant = slot_next_q[read_slot];
    read_final = slot_iteration_q[read_slot] == slot_cfg_q[read_slot].limit;
  end

  // Result of an iteration, with the criterion from the datapath
  always_comb begin
    event_now = event_q[RESULT_STAGES];
    result_criterion = datapath_seq_result_valid && datapath_seq_result.slot == event_now.slot &&
        datapath_seq_result.criterion;
    result_done = event_now.valid && (event_now.final_iteration ||
                                      (event_now.early_check && result_criterion));
    result_wake = event_now.valid && event_now.early_check && !result_done;
  end

  // Slot events and pending columns
  always_comb begin
    release_now = release_q[RELEASE_STAGES];
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_start[s] = core_seq_start_valid && core_seq_start_slot == 1'(s);
      slot_read[s]  = read_go && read_slot == 1'(s);
      slot_wake[s]  = result_wake && event_now.slot == 1'(s);
      slot_done[s]  = result_done && event_now.slot == 1'(s);
      for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) begin
        slot_set_mask[s][c] = slot_read[s] && slot_next_q[s].column == COLUMN_W'(c);
        slot_clear_mask[s][c] = release_now.valid && release_now.slot == 1'(s) &&
            release_now.column == COLUMN_W'(c);
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_active_q[s] <= 1'b0;
        slot_reads_left_q[s] <= 1'b0;
        slot_waiting_q[s] <= 1'b0;
        slot_cfg_q[s] <= '0;
        slot_iteration_q[s] <= '0;
        slot_next_q[s] <= '0;
        slot_after_q[s] <= '0;
        slot_pending_q[s] <= '0;
      end else if (flush) begin
        slot_active_q[s] <= 1'b0;
        slot_reads_left_q[s] <= 1'b0;
        slot_waiting_q[s] <= 1'b0;
        slot_pending_q[s] <= '0;
      end else begin
        // Start at iteration 1, edge 0
        if (slot_start[s]) begin
          slot_active_q[s] <= 1'b1;
          slot_reads_left_q[s] <= 1'b1;
          slot_waiting_q[s] <= 1'b0;
          slot_cfg_q[s] <= core_seq_start_cfg;
          slot_iteration_q[s] <= ITER_W'(1);
          slot_next_q[s] <= start_rom;
          slot_after_q[s] <= EDGE_W'(1);
        end

        // Advance to the next circulant
        if (slot_read[s]) begin
          slot_next_q[s]  <= slot_rom[s];
          slot_after_q[s] <= slot_rom[s].code_last ? '0 : slot_after_q[s] + EDGE_W'(1);
          if (slot_next_q[s].code_last) begin
            if (slot_iteration_q[s] == slot_cfg_q[s].limit) slot_reads_left_q[s] <= 1'b0;
            else if (slot_cfg_q[s].early_stop) slot_waiting_q[s] <= 1'b1;
            else slot_iteration_q[s] <= slot_iteration_q[s] + ITER_W'(1);
          end
        end

        // Iteration result
        if (slot_wake[s]) begin
          slot_waiting_q[s]   <= 1'b0;
          slot_iteration_q[s] <= slot_iteration_q[s] + ITER_W'(1);
        end
        if (slot_done[s]) begin
          slot_active_q[s] <= 1'b0;
          slot_reads_left_q[s] <= 1'b0;
          slot_waiting_q[s] <= 1'b0;
        end

        slot_pending_q[s] <= (slot_pending_q[s] | slot_set_mask[s]) & ~slot_clear_mask[s];
      end
    end
  end

  // Layer being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      reading_slot_q <= 1'b0;
      reading_first_q <= 1'b0;
      reading_set_q <= '0;
      last_slot_q <= 1'b1;
    end else if (flush) begin
      reading_q <= 1'b0;
      reading_slot_q <= 1'b0;
      reading_first_q <= 1'b0;
      reading_set_q <= '0;
      last_slot_q <= 1'b1;
    end else begin
      if (!reading_q && read_want) last_slot_q <= select_slot;
      reading_q <= read_want && !(read_go && read_circulant.layer_last);
      if (read_want) begin
        reading_slot_q  <= read_slot;
        reading_first_q <= read_first && !read_go;
      end
      if (read_go && read_first) reading_set_q <= alloc_set_q;
    end
  end

  // State sets, in selection order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_held_q   <= '0;
      alloc_set_q  <= '0;
      write_set_q  <= '0;
      set_record_q <= '0;
    end else if (flush) begin
      set_held_q   <= '0;
      alloc_set_q  <= '0;
      write_set_q  <= '0;
      set_record_q <= '0;
    end else begin
      if (write_release) begin
        set_held_q[write_set_q] <= 1'b0;
        write_set_q <= set_after(write_set_q);
      end
      if (read_go && read_first) begin
        set_held_q[alloc_set_q] <= 1'b1;
        alloc_set_q <= set_after(alloc_set_q);
      end

      for (int unsigned k = 0; k < STATE_SETS; k++) begin
        if (set_record_q[k].read_done && set_record_q[k].age != AGE_READY) begin
          set_record_q[k].age <= set_record_q[k].age + AGE_W'(1);
        end
        if (read_go && read_first && alloc_set_q == SET_W'(k)) begin
          set_record_q[k].slot <= read_slot;
          set_record_q[k].code <= slot_cfg_q[read_slot].code;
          set_record_q[k].first <= read_circulant;
          set_record_q[k].read_done <= 1'b0;
          set_record_q[k].age <= '0;
          set_record_q[k].final_iteration <= 1'b0;
          set_record_q[k].early_check <= 1'b0;
        end
        if (read_go && read_circulant.layer_last && read_set == SET_W'(k)) begin
          set_record_q[k].read_done <= 1'b1;
          set_record_q[k].age <= AGE_W'(1);
          set_record_q[k].final_iteration <= read_circulant.code_last && read_final;
          set_record_q[k].early_check <= read_circulant.code_last &&
              slot_cfg_q[read_slot].early_stop;
        end
      end
    end
  end

  // Write phase. The edge after the next write is kept ahead, so the table is looked up from
  // registers only, also for a phase that follows the previous one back to back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      write_next_q <= '0;
      write_after_q <= '0;
    end else if (flush) begin
      writing_q <= 1'b0;
      write_after_q <= '0;
    end else begin
      writing_q <= write_go && !write_circulant.layer_last;
      if (write_go && !write_circulant.layer_last) write_next_q <= write_rom;
      if (write_release) begin
        write_after_q <= write_following_edge + EDGE_W'(1);
      end else if (write_go) begin
        write_after_q <= write_after_q + EDGE_W'(1);
      end else begin
        write_after_q <= write_head.first.edge_index + EDGE_W'(1);
      end
    end
  end

  // Issue registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_datapath_read_valid <= 1'b0;
      seq_datapath_read <= '0;
      seq_datapath_write_valid <= 1'b0;
      seq_datapath_write <= '0;
    end else if (flush) begin
      seq_datapath_read_valid  <= 1'b0;
      seq_datapath_write_valid <= 1'b0;
    end else begin
      seq_datapath_read_valid <= read_go;
      if (read_go) begin
        seq_datapath_read.slot <= read_slot;
        seq_datapath_read.code <= slot_cfg_q[read_slot].code;
        seq_datapath_read.layer <= read_circulant.layer;
        seq_datapath_read.position <= read_circulant.position;
        seq_datapath_read.edge_index <= read_circulant.edge_index;
        seq_datapath_read.column <= read_circulant.column;
        seq_datapath_read.shift <= read_circulant.shift;
        seq_datapath_read.set <= read_set;
        seq_datapath_read.first <= read_first;
        seq_datapath_read.last <= read_circulant.layer_last;
        seq_datapath_read.iteration_last <= read_circulant.code_last;
        seq_datapath_read.first_iteration <= slot_iteration_q[read_slot] == ITER_W'(1);
      end
      seq_datapath_write_valid <= write_go;
      if (write_go) begin
        seq_datapath_write.slot <= write_head.slot;
        seq_datapath_write.code <= write_head.code;
        seq_datapath_write.position <= write_circulant.position;
        seq_datapath_write.column <= write_circulant.column;
        seq_datapath_write.shift <= write_circulant.shift;
        seq_datapath_write.set <= write_set_q;
        seq_datapath_write.last <= write_circulant.layer_last;
        seq_datapath_write.iteration_last <= write_circulant.code_last;
      end
    end
  end

  // Pending release, WRITE_TO_READ - 1 cycles after the write decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (flush) begin
      release_q <= '0;
    end else begin
      release_q[2].valid  <= seq_datapath_write_valid;
      release_q[2].slot   <= seq_datapath_write.slot;
      release_q[2].column <= seq_datapath_write.column;
      for (int unsigned k = 3; k <= RELEASE_STAGES; k++) release_q[k] <= release_q[k-1];
    end
  end

  // Iteration ends on their way to the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (flush) begin
      event_q <= '0;
    end else begin
      event_q[1].valid <= write_go && write_circulant.code_last;
      event_q[1].slot <= write_head.slot;
      event_q[1].final_iteration <= write_head.final_iteration;
      event_q[1].early_check <= write_head.early_check;
      for (int unsigned k = 2; k <= RESULT_STAGES; k++) event_q[k] <= event_q[k-1];
    end
  end

  // Done report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_core_done_valid  <= 1'b0;
      seq_core_done_slot   <= 1'b0;
      seq_core_done_status <= '0;
    end else if (flush) begin
      seq_core_done_valid <= 1'b0;
    end else begin
      seq_core_done_valid <= result_done;
      if (result_done) begin
        seq_core_done_slot <= event_now.slot;
        seq_core_done_status.criterion <= result_criterion;
        seq_core_done_status.iterations <= slot_iteration_q[event_now.slot];
      end
    end
  end

endmodule

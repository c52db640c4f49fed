// Two-codeword input buffer, with row assembly at the stream's pace and the copy into a slot
//
// Each half holds one codeword in transmitted order, 24 rows of 81 LLRs in its own RAM. Beats
// arrive already placed by the framing and are merged into a pair of row registers, the row the
// beat starts in and the next one, and a row goes to a short write queue when the position
// leaves it. Repeated LLRs are added into the same pair, so the row that will enter the pair is
// read one row ahead, and rows still in the write queue or the pair are taken from there. The copy
// reads the rows in order through a two-row window and cuts each block column out of it, putting
// 127 in the shortened lanes and 0 in the punctured lanes.
module lsd_ldpc_input_buffer
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned OFFSET_W  = 7,
    localparam int unsigned LANE_W    = 6,
    localparam int unsigned CORE_W    = 2
) (
    input logic clk,
    input logic rst_n,
    input logic regs_flush,

    // Decided beats and items from the framing
    input  logic                          framing_buffer_token,
    input  logic                          framing_buffer_valid,
    input  logic                          framing_buffer_first,
    input  logic                          framing_buffer_last,
    input  logic                          framing_buffer_abort,
    input  logic        [   OFFSET_W-1:0] framing_buffer_offset,
    input  logic        [   OFFSET_W-1:0] framing_buffer_end,
    input  logic        [     LANE_W-1:0] framing_buffer_wrap_lanes,
    input  logic        [   COLUMN_W-1:0] framing_buffer_row,
    input  logic                          framing_buffer_repeat,
    input  logic                          framing_buffer_advance,
    input  logic                          framing_buffer_wrap,
    input  logic        [  IN_DATA_W-1:0] framing_buffer_data,
    input  logic        [  IN_DATA_W-1:0] framing_buffer_wrap_data,
    input  logic        [BIT_INDEX_W-1:0] framing_buffer_info_length,
    input  logic        [BIT_INDEX_W-1:0] framing_buffer_parity_length,
    input  item_meta_t                    framing_buffer_meta,
    input  decode_cfg_t                   framing_buffer_cfg,
    input  logic                          framing_buffer_marker_before,
    input  item_meta_t                    framing_buffer_before_meta,
    input  logic                          framing_buffer_marker_after,
    input  item_meta_t                    framing_buffer_after_meta,
    output logic                          buffer_framing_busy,
    output logic                          buffer_framing_full,
    output logic                          buffer_framing_one_full,

    // Items to the item queue, in this order
    output logic        buffer_input_before,
    output item_meta_t  buffer_input_before_meta,
    output logic        buffer_input_push,
    output logic        buffer_input_half,
    output item_meta_t  buffer_input_meta,
    output decode_cfg_t buffer_input_cfg,
    output logic        buffer_input_after,
    output item_meta_t  buffer_input_after_meta,
    output logic        buffer_input_holding,

    // Copy requests
    input  logic                     input_buffer_copy,
    input  logic                     input_buffer_copy_half,
    input  logic        [CORE_W-1:0] input_buffer_copy_core,
    input  logic                     input_buffer_copy_slot,
    input  decode_cfg_t              input_buffer_copy_cfg,
    output logic                     buffer_input_copy_idle,

    // Cores
    output logic        [NUM_CORES-1:0] input_core_load_valid,
    output logic                        input_core_load_slot,
    output logic        [ COLUMN_W-1:0] input_core_load_column,
    output llr_row_t                    input_core_load_row,
    output logic        [NUM_CORES-1:0] input_core_start_valid,
    output logic                        input_core_start_slot,
    output decode_cfg_t                 input_core_start_cfg
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned ROWS = BLOCK_COLUMNS;
  localparam int unsigned ROW_W = $bits(llr_row_t);
  localparam int unsigned LANE_INDEX_W = 7;
  localparam int unsigned SUM_W = LLR_W + 1;
  localparam int unsigned WRITES = 4;
  localparam int unsigned WRITES_W = 3;
  localparam logic signed [SUM_W-1:0] SUM_HIGH = SUM_W'(LLR_MAX);
  localparam logic signed [SUM_W-1:0] SUM_LOW = -SUM_W'(LLR_MAX);
  localparam logic [OFFSET_W-1:0] ROW_LANES = OFFSET_W'(Z_MAX);
  localparam logic [COLUMN_W-1:0] NO_ROW = '1;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILL,
    HALF_FULL
  } half_state_e;

  typedef enum logic {
    COPY_FIRST,
    COPY_ROWS
  } copy_phase_e;

  typedef struct packed {
    logic                half;
    logic [COLUMN_W-1:0] row;
    llr_row_t            data;
  } row_write_t;

  typedef struct packed {
    logic        leading;
    item_meta_t  leading_meta;
    logic        codeword;
    logic        half;
    item_meta_t  meta;
    decode_cfg_t cfg;
    logic        trailing;
    item_meta_t  trailing_meta;
  } items_t;

  // Halves, as the framing has decided them
  half_state_e [HALVES-1:0] half_state_q;
  logic [HALVES-1:0][BIT_INDEX_W-1:0] half_info_q;
  logic [HALVES-1:0][BIT_INDEX_W-1:0] half_parity_q;
  logic [HALVES-1:0] half_free;
  logic fill_active_q;
  logic fill_half_q;
  logic start_half;
  logic beat_half;

  // RAM ports
  logic [HALVES-1:0] ram_read_enable;
  logic [HALVES-1:0][COLUMN_W-1:0] ram_read_address;
  logic [HALVES-1:0][ROW_W-1:0] ram_read_data;
  logic [HALVES-1:0] ram_write_enable;

  // Merge stage
  logic merge_valid_q;
  logic merge_first_q;
  logic merge_last_q;
  logic merge_abort_q;
  logic merge_half_q;
  logic [OFFSET_W-1:0] merge_offset_q;
  logic [OFFSET_W-1:0] merge_end_q;
  logic [LANE_W-1:0] merge_wrap_lanes_q;
  logic [COLUMN_W-1:0] merge_row_q;
  logic merge_repeat_q;
  logic merge_advance_q;
  logic merge_wrap_q;
  llr_t [IN_LANES-1:0] merge_data_q;
  llr_t [IN_LANES-1:0] merge_wrap_data_q;
  logic restart;
  logic shift;
  logic spill;
  llr_row_t merged_low;
  llr_row_t merged_high;
  llr_row_t restart_low;
  llr_row_t restart_high;
  llr_row_t incoming;

  // Row pair and the first two rows of the word, kept for the restart of the repetition
  llr_row_t pair_low_q;
  llr_row_t pair_high_q;
  llr_row_t head_low_q;
  llr_row_t head_high_q;
  logic pair_active_q;
  logic pair_half_q;
  logic pair_repeat_q;
  logic [COLUMN_W-1:0] row_q;
  logic pair_moves;

  // Prefetch of the row that enters the pair next
  llr_row_t prefetch_q;
  logic [COLUMN_W-1:0] prefetch_row_q;
  logic prefetch_pending_q;
  logic prefetch_want;
  logic prefetch_issue;
  logic head_hit;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic capture;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write queue: the head is written in its cycle, the others wait behind it
  logic write_valid_q;
  logic write_half_q;
  logic [COLUMN_W-1:0] write_row_q;
  llr_row_t write_data_q;
  row_write_t [WRITES-2:0] waiting_q;
  logic [WRITES-2:0] waiting_valid_q;
  row_write_t [WRITES-1:0] queue_now;
  logic [WRITES-1:0] queue_now_valid;
  row_write_t [2:0] new_write;
  logic [2:0] new_valid;
  row_write_t [WRITES-1:0] queue_next;
  logic [WRITES-1:0] queue_next_valid;

  // Items, two stages behind the merge so that a codeword's rows are written before its copy
  items_t items_merge_q;
  items_t items_wait_q;
  logic items_merge_valid_q;
  logic items_wait_valid_q;
  items_t items_decided;

  // Copy
  logic copy_active_q;
  copy_phase_e copy_phase_q;
  logic copy_half_q;
  logic [COLUMN_W-1:0] copy_row_q;
  logic [COLUMN_W-1:0] copy_read_q;
  logic [OFFSET_W-1:0] copy_offset_q;
  logic [BIT_INDEX_W-1:0] copy_left_q;
  logic copy_parity_q;
  logic [CORE_W-1:0] copy_core_q;
  logic copy_slot_q;
  decode_cfg_t copy_cfg_q;
  llr_row_t window_q;
  logic copy_last;
  logic copy_run;
  logic copy_read;
  logic [LANE_INDEX_W-1:0] copy_z;
  logic [COLUMN_W-1:0] copy_info_rows;
  logic [LANE_INDEX_W-1:0] copy_take;
  logic [OFFSET_W:0] copy_sum;
  logic copy_step;
  llr_row_t cut;

  logic read_valid_s1;
  logic read_last_s1;
  logic [COLUMN_W-1:0] read_row_s1;
  logic [CORE_W-1:0] read_core_s1;
  logic read_slot_s1;
  decode_cfg_t read_cfg_s1;
  llr_row_t read_cut_s1;
  logic [LANE_INDEX_W-1:0] read_take_s1;
  logic [LANE_INDEX_W-1:0] read_z_s1;
  logic read_parity_s1;
  decode_cfg_t load_cfg_q;
  logic load_last_q;
  logic [CORE_W-1:0] load_core_q;
  llr_row_t load_row;

  function automatic llr_t saturate_add(llr_t left, llr_t right);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(left) + SUM_W'(right);
    if (sum > SUM_HIGH) return llr_t'(LLR_MAX);
    if (sum < SUM_LOW) return llr_t'(-LLR_MAX);
    return llr_t'(sum);
  endfunction

  // Half states
  for (genvar h = 0; h < HALVES; h++) begin : g_free
    assign half_free[h] = half_state_q[h] == HALF_FREE;
  end

  // A half that is aborted by this beat can take the codeword the beat starts
  assign start_half = !(half_free[0] || (framing_buffer_abort && fill_active_q && !fill_half_q));
  assign beat_half = framing_buffer_first ? start_half : fill_half_q;

  assign buffer_framing_busy = !half_free[0] && !half_free[1];
  assign buffer_framing_full = (half_state_q[0] == HALF_FULL) && (half_state_q[1] == HALF_FULL);
  assign buffer_framing_one_full = (half_state_q[0] == HALF_FULL) || (half_state_q[1] == HALF_FULL);
  assign buffer_input_holding = !half_free[0] || !half_free[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q  <= {HALVES{HALF_FREE}};
      fill_active_q <= 1'b0;
      fill_half_q   <= 1'b0;
    end else if (regs_flush) begin
      half_state_q  <= {HALVES{HALF_FREE}};
      fill_active_q <= 1'b0;
    end else begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (framing_buffer_first && start_half == 1'(h)) begin
          half_state_q[h] <= framing_buffer_last ? HALF_FULL : HALF_FILL;
        end else if (fill_active_q && fill_half_q == 1'(h) &&
                     (framing_buffer_abort || framing_buffer_last)) begin
          half_state_q[h] <= framing_buffer_abort ? HALF_FREE : HALF_FULL;
        end else if (copy_last && copy_half_q == 1'(h)) begin
          half_state_q[h] <= HALF_FREE;
        end
      end
      if (framing_buffer_first) begin
        fill_active_q <= !framing_buffer_last;
        fill_half_q   <= start_half;
      end else if (framing_buffer_abort || framing_buffer_last) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (framing_buffer_first && start_half == 1'(h)) begin
        half_info_q[h]   <= framing_buffer_info_length;
        half_parity_q[h] <= framing_buffer_parity_length;
      end
    end
  end

  // Merge stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
      merge_abort_q <= 1'b0;
    end else if (regs_flush) begin
      merge_valid_q <= 1'b0;
      merge_abort_q <= 1'b0;
    end else begin
      merge_valid_q <= framing_buffer_valid;
      merge_abort_q <= framing_buffer_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (framing_buffer_valid) begin
      merge_first_q <= framing_buffer_first;
      merge_last_q <= framing_buffer_last;
      merge_half_q <= beat_half;
      merge_offset_q <= framing_buffer_offset;
      merge_end_q <= framing_buffer_end;
      merge_wrap_lanes_q <= framing_buffer_wrap_lanes;
      merge_row_q <= framing_buffer_row;
      merge_repeat_q <= framing_buffer_repeat;
      merge_advance_q <= framing_buffer_advance;
      merge_wrap_q <= framing_buffer_wrap;
      merge_data_q <= framing_buffer_data;
      merge_wrap_data_q <= framing_buffer_wrap_data;
    end
  end

  // Lanes of the beat: from the offset to the end in the pair, and from lane 0 of the word's first
  // row where the transmitted word starts again. The two never meet in one row lane, because a
  // repeated word is longer than a beat.
  for (genvar j = 0; j < Z_MAX; j++) begin : g_merge
    logic low_covered;
    logic high_covered;
    logic wrap_covered;
    llr_t low_value;
    llr_t high_value;
    llr_t wrap_value;
    llr_t restart_base;
    assign low_covered = (OFFSET_W'(j) >= merge_offset_q) && (OFFSET_W'(j) < merge_end_q);
    if (j < IN_LANES) begin : g_beat
      assign high_covered = OFFSET_W'(j + Z_MAX) < merge_end_q;
      assign wrap_covered = LANE_W'(j) < merge_wrap_lanes_q;
    end else begin : g_past_beat
      assign high_covered = 1'b0;
      assign wrap_covered = 1'b0;
    end
    assign low_value = merge_data_q[j%IN_LANES];
    assign high_value = merge_data_q[(j+Z_MAX)%IN_LANES];
    assign wrap_value = merge_wrap_data_q[j%IN_LANES];
    assign merged_low[j] = !low_covered ? pair_low_q[j] : merge_repeat_q ? saturate_add(
        pair_low_q[j], low_value
    ) : low_value;
    assign merged_high[j] = !high_covered ? pair_high_q[j] : merge_repeat_q ? saturate_add(
        pair_high_q[j], high_value
    ) : high_value;
    assign restart_base = (merge_row_q == '0) ? pair_low_q[j] : head_low_q[j];
    assign restart_low[j] = wrap_covered ? saturate_add(
        restart_base, wrap_value
    ) : (merge_row_q == '0) ? merged_low[j] : head_low_q[j];
  end

  assign restart_high = (merge_row_q == '0) ? merged_high :
      (merge_row_q == COLUMN_W'(1)) ? merged_low : head_high_q;

  // Events of the merged beat
  assign restart = merge_valid_q && merge_wrap_q && !merge_last_q;
  assign shift = merge_valid_q && merge_advance_q && !merge_last_q;
  assign spill = merge_end_q > ROW_LANES;
  assign pair_moves = merge_abort_q || (merge_valid_q && (merge_first_q || merge_last_q ||
      restart || shift));

  // Prefetch. The row two above the pair's low row is read while the pair holds its rows. A row
  // that the write queue's head writes in this cycle is taken from there instead, because the RAM
  // returns undefined data for it.
  assign head_hit = write_valid_q && write_half_q == pair_half_q && write_row_q == row_q;
  assign prefetch_want = pair_active_q && pair_repeat_q && row_q < COLUMN_W'(ROWS) &&
      prefetch_row_q != row_q && !pair_moves;
  assign prefetch_issue = prefetch_want && !head_hit;
  assign incoming = head_hit ? write_data_q : prefetch_pending_q ?
      llr_row_t'(ram_read_data[pair_half_q]) : prefetch_q;
  assign capture = shift && merge_repeat_q && !head_hit && row_q < COLUMN_W'(ROWS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_row_q <= NO_ROW;
      prefetch_pending_q <= 1'b0;
    end else if (regs_flush || pair_moves) begin
      prefetch_row_q <= NO_ROW;
      prefetch_pending_q <= 1'b0;
    end else begin
      prefetch_pending_q <= prefetch_issue;
      if (prefetch_issue || head_hit) prefetch_row_q <= row_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_hit) prefetch_q <= write_data_q;
    else if (prefetch_pending_q) prefetch_q <= llr_row_t'(ram_read_data[pair_half_q]);
  end

  // Pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_active_q <= 1'b0;
      pair_half_q   <= 1'b0;
      pair_repeat_q <= 1'b0;
      row_q         <= COLUMN_W'(2);
    end else if (regs_flush) begin
      pair_active_q <= 1'b0;
    end else begin
      if (merge_valid_q) begin
        pair_active_q <= !merge_last_q;
        pair_half_q <= merge_half_q;
        pair_repeat_q <= merge_repeat_q || restart;
        row_q <= restart ? COLUMN_W'(2) : merge_row_q + COLUMN_W'(shift ? 3 : 2);
      end else if (merge_abort_q) begin
        pair_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      pair_low_q  <= restart_low;
      pair_high_q <= restart_high;
    end else if (shift) begin
      pair_low_q  <= merged_high;
      pair_high_q <= incoming;
    end else if (merge_valid_q) begin
      pair_low_q  <= merged_low;
      pair_high_q <= merged_high;
    end
    if (shift && merge_row_q == '0) head_low_q <= merged_low;
    if (shift && merge_row_q == COLUMN_W'(1)) head_high_q <= merged_low;
  end

  // Rows to write: the row left by a shift, or every touched row of the pair when the word
  // restarts or the codeword ends, and the restarted first row when the codeword ends in it
  always_comb begin
    new_write = '0;
    new_valid = '0;
    new_write[0] = '{half: merge_half_q, row: merge_row_q, data: merged_low};
    new_write[1] = '{half: merge_half_q, row: merge_row_q + COLUMN_W'(1), data: merged_high};
    new_write[2] = '{half: merge_half_q, row: '0, data: restart_low};
    if (merge_valid_q && (shift || restart || merge_last_q)) begin
      new_valid[0] = 1'b1;
      new_valid[1] = (restart || merge_last_q) && spill;
      new_valid[2] = merge_last_q && merge_wrap_lanes_q != '0;
    end
  end

  // Write queue. Rows of an aborted codeword that still wait are dropped, so no write reaches a
  // half after it has been freed.
  assign queue_now[0] = '{half: write_half_q, row: write_row_q, data: write_data_q};
  assign queue_now_valid[0] = write_valid_q;
  for (genvar i = 1; i < WRITES; i++) begin : g_queue_now
    assign queue_now[i] = waiting_q[i-1];
    assign queue_now_valid[i] = waiting_valid_q[i-1];
  end

  always_comb begin
    logic [WRITES_W-1:0] fill;
    queue_next = '0;
    queue_next_valid = '0;
    fill = '0;
    for (int unsigned i = 1; i < WRITES; i++) begin
      if (queue_now_valid[i] && !(merge_abort_q && queue_now[i].half == pair_half_q)) begin
        queue_next[fill[1:0]] = queue_now[i];
        queue_next_valid[fill[1:0]] = 1'b1;
        fill = fill + WRITES_W'(1);
      end
    end
    for (int unsigned k = 0; k < 3; k++) begin
      if (new_valid[k] && fill < WRITES_W'(WRITES)) begin
        queue_next[fill[1:0]] = new_write[k];
        queue_next_valid[fill[1:0]] = 1'b1;
        fill = fill + WRITES_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q   <= 1'b0;
      waiting_valid_q <= '0;
    end else if (regs_flush) begin
      write_valid_q   <= 1'b0;
      waiting_valid_q <= '0;
    end else begin
      write_valid_q   <= queue_next_valid[0];
      waiting_valid_q <= queue_next_valid[WRITES-1:1];
    end
  end

  always_ff @(posedge clk) begin
    write_half_q <= queue_next[0].half;
    write_row_q  <= queue_next[0].row;
    write_data_q <= queue_next[0].data;
    for (int unsigned i = 1; i < WRITES; i++) waiting_q[i-1] <= queue_next[i];
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_write
    assign ram_write_enable[h] = write_valid_q && (write_half_q == 1'(h));
  end

  // Items
  assign items_decided = '{
          leading: framing_buffer_marker_before,
          leading_meta: framing_buffer_before_meta,
          codeword: framing_buffer_last,
          half: beat_half,
          meta: framing_buffer_meta,
          cfg: framing_buffer_cfg,
          trailing: framing_buffer_marker_after,
          trailing_meta: framing_buffer_after_meta
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_merge_valid_q <= 1'b0;
      items_wait_valid_q  <= 1'b0;
      buffer_input_before <= 1'b0;
      buffer_input_push   <= 1'b0;
      buffer_input_after  <= 1'b0;
    end else if (regs_flush) begin
      items_merge_valid_q <= 1'b0;
      items_wait_valid_q  <= 1'b0;
      buffer_input_before <= 1'b0;
      buffer_input_push   <= 1'b0;
      buffer_input_after  <= 1'b0;
    end else begin
      items_merge_valid_q <= framing_buffer_token && (framing_buffer_marker_before ||
          framing_buffer_last || framing_buffer_marker_after);
      items_wait_valid_q <= items_merge_valid_q;
      buffer_input_before <= items_wait_valid_q && items_wait_q.leading;
      buffer_input_push <= items_wait_valid_q && items_wait_q.codeword;
      buffer_input_after <= items_wait_valid_q && items_wait_q.trailing;
    end
  end

  always_ff @(posedge clk) begin
    if (framing_buffer_token) items_merge_q <= items_decided;
    if (items_merge_valid_q) items_wait_q <= items_merge_q;
    if (items_wait_valid_q) begin
      buffer_input_before_meta <= items_wait_q.leading_meta;
      buffer_input_half <= items_wait_q.half;
      buffer_input_meta <= items_wait_q.meta;
      buffer_input_cfg <= items_wait_q.cfg;
      buffer_input_after_meta <= items_wait_q.trailing_meta;
    end
  end

  // Copy. Each block column takes its LLRs from a window of two rows at the running offset, and
  // the window moves on one row when the offset passes its end. The copy starts with the offset at
  // the end of the window's low row, so block column 0 is cut from row 0 as soon as it is read.
  assign copy_z = LANE_INDEX_W'(code_z(copy_cfg_q.code));
  assign copy_info_rows = COLUMN_W'(code_info_columns(copy_cfg_q.code));
  assign copy_run = copy_active_q && copy_phase_q == COPY_ROWS;
  assign copy_last = copy_run && copy_row_q == COLUMN_W'(ROWS - 1);
  assign copy_take = (copy_left_q < BIT_INDEX_W'(copy_z)) ? LANE_INDEX_W'(copy_left_q) : copy_z;
  assign copy_sum = {1'b0, copy_offset_q} + (OFFSET_W + 1)'(copy_take);
  assign copy_step = copy_sum >= (OFFSET_W + 1)'(Z_MAX);
  assign copy_read = copy_active_q && (copy_phase_q == COPY_FIRST || copy_step) &&
      copy_read_q < COLUMN_W'(ROWS);
  assign cut = llr_row_t'({ram_read_data[copy_half_q], window_q} >> (int'(copy_offset_q) * LLR_W));
  assign buffer_input_copy_idle = !copy_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_phase_q  <= COPY_FIRST;
    end else if (regs_flush) begin
      copy_active_q <= 1'b0;
    end else if (input_buffer_copy) begin
      copy_active_q <= 1'b1;
      copy_phase_q  <= COPY_FIRST;
    end else if (copy_active_q) begin
      copy_active_q <= !copy_last;
      copy_phase_q  <= COPY_ROWS;
    end
  end

  always_ff @(posedge clk) begin
    if (input_buffer_copy) begin
      copy_half_q <= input_buffer_copy_half;
      copy_core_q <= input_buffer_copy_core;
      copy_slot_q <= input_buffer_copy_slot;
      copy_cfg_q <= input_buffer_copy_cfg;
      copy_row_q <= '0;
      copy_read_q <= '0;
      copy_offset_q <= ROW_LANES;
      copy_left_q <= half_info_q[input_buffer_copy_half];
      copy_parity_q <= 1'b0;
    end else if (copy_active_q) begin
      if (copy_read) copy_read_q <= copy_read_q + COLUMN_W'(1);
      if (copy_run && copy_step) window_q <= llr_row_t'(ram_read_data[copy_half_q]);
      if (copy_run) begin
        copy_row_q <= copy_row_q + COLUMN_W'(1);
        copy_offset_q <= copy_step ? OFFSET_W'(copy_sum - (OFFSET_W + 1)'(Z_MAX)) :
            OFFSET_W'(copy_sum);
        if (copy_row_q + COLUMN_W'(1) == copy_info_rows) begin
          copy_left_q   <= half_parity_q[copy_half_q];
          copy_parity_q <= 1'b1;
        end else begin
          copy_left_q <= copy_left_q - BIT_INDEX_W'(copy_take);
        end
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_read
    assign ram_read_enable[h] = (copy_read && copy_half_q == 1'(h)) ||
        (prefetch_issue && pair_half_q == 1'(h));
    assign ram_read_address[h] = (copy_read && copy_half_q == 1'(h)) ? copy_read_q : row_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_last_s1  <= 1'b0;
    end else begin
      read_valid_s1 <= copy_run && !regs_flush;
      read_last_s1  <= copy_last && !regs_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_run) begin
      read_row_s1 <= copy_row_q;
      read_core_s1 <= copy_core_q;
      read_slot_s1 <= copy_slot_q;
      read_cfg_s1 <= copy_cfg_q;
      read_cut_s1 <= cut;
      read_take_s1 <= copy_take;
      read_z_s1 <= copy_z;
      read_parity_s1 <= copy_parity_q;
    end
  end

  // Lanes past the LLRs of the column: 127 where shortened, 0 where punctured and past Z
  for (genvar j = 0; j < Z_MAX; j++) begin : g_lane
    assign load_row[j] = (LANE_INDEX_W'(j) >= read_z_s1) ? '0 :
        (LANE_INDEX_W'(j) < read_take_s1) ? read_cut_s1[j] :
        read_parity_s1 ? '0 : llr_t'(LLR_MAX);
  end

  // Loads, then the start in the cycle after the last row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_core_load_valid <= '0;
      input_core_start_valid <= '0;
      load_last_q <= 1'b0;
    end else if (regs_flush) begin
      input_core_load_valid <= '0;
      input_core_start_valid <= '0;
      load_last_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        input_core_load_valid[c]  <= read_valid_s1 && (read_core_s1 == CORE_W'(c));
        input_core_start_valid[c] <= load_last_q && (load_core_q == CORE_W'(c));
      end
      load_last_q <= read_valid_s1 && read_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      input_core_load_slot <= read_slot_s1;
      input_core_load_column <= read_row_s1;
      input_core_load_row <= load_row;
      load_core_q <= read_core_s1;
      load_cfg_q <= read_cfg_s1;
    end
    if (load_last_q) begin
      input_core_start_slot <= input_core_load_slot;
      input_core_start_cfg  <= load_cfg_q;
    end
  end

  // Buffer halves. The copy cuts several block columns from one row that it read a few cycles
  // before, so these RAMs hold their read data.
  for (genvar h = 0; h < HALVES; h++) begin : g_ram
    lsd_ldpc_ram #(
        .DEPTH    (ROWS),
        .WIDTH    (ROW_W),
        .READ_HOLD(1'b1)
    ) u_ram (
        .clk          (clk),
        .read_enable  (ram_read_enable[h]),
        .read_address (ram_read_address[h]),
        .read_data    (ram_read_data[h]),
        .write_enable (ram_write_enable[h]),
        .write_address(write_row_q),
        .write_data   (write_data_q)
    );
  end

endmodule

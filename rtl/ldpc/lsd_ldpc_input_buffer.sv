// Two-codeword input buffer with row assembly and the copy into a slot
//
// Each half holds one codeword as 24 rows of Z lanes in its own RAM, so the copy of one half never
// waits for the other half's reads. LLRs arrive in transmitted order and are placed into a row
// register one row at a time, skipping the shortened gap, and a row is written when the position
// leaves it. Repeated LLRs go through the same row register: the row is prefetched from the RAM,
// the LLRs are added with saturation and the row is written back when left. Shortened and
// punctured lanes are never written; the copy replaces them with 127 and 0 on the way out.
module lsd_ldpc_input_buffer
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned LANE_W    = 6,
    localparam int unsigned CORE_W    = 2
) (
    input logic clk,
    input logic rst_n,
    input logic regs_flush,

    // Beats from the framing
    input  logic                          framing_buffer_valid,
    input  logic        [  IN_DATA_W-1:0] framing_buffer_data,
    input  logic        [     LANE_W-1:0] framing_buffer_lanes,
    input  logic                          framing_buffer_first,
    input  logic                          framing_buffer_last,
    input  logic        [BIT_INDEX_W-1:0] framing_buffer_info_length,
    input  logic        [BIT_INDEX_W-1:0] framing_buffer_parity_length,
    input  logic                          framing_buffer_repeat,
    input  item_meta_t                    framing_buffer_meta,
    input  decode_cfg_t                   framing_buffer_cfg,
    output logic                          buffer_framing_done,
    input  logic                          framing_buffer_abort,
    output logic                          buffer_framing_full,

    // Complete codewords to the item queue
    output logic        buffer_input_push,
    output logic        buffer_input_half,
    output item_meta_t  buffer_input_meta,
    output decode_cfg_t buffer_input_cfg,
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
  localparam int unsigned ROTATE_W = 5;
  localparam int unsigned SUM_W = LLR_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_HIGH = SUM_W'(LLR_MAX);
  localparam logic signed [SUM_W-1:0] SUM_LOW = -SUM_W'(LLR_MAX);

  typedef struct packed {
    logic [BIT_INDEX_W-1:0]  left;
    logic [LANE_INDEX_W-1:0] space;
    logic [BIT_INDEX_W-1:0]  after_row;
    logic                    row_first;
    logic                    segment_first;
  } segment_start_t;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILL,
    HALF_FULL
  } half_state_e;

  // Halves
  half_state_e [HALVES-1:0] half_state_q;
  logic [HALVES-1:0][BIT_INDEX_W-1:0] half_info_end_q;
  logic [HALVES-1:0][BIT_INDEX_W-1:0] half_info_bits_q;
  logic [HALVES-1:0][BIT_INDEX_W-1:0] half_parity_end_q;
  logic [HALVES-1:0][LANE_INDEX_W-1:0] half_z_q;
  logic [HALVES-1:0] half_free;

  // RAM ports
  logic [HALVES-1:0] ram_read_enable;
  logic [HALVES-1:0][COLUMN_W-1:0] ram_read_address;
  logic [HALVES-1:0][ROW_W-1:0] ram_read_data;
  logic [HALVES-1:0] ram_write_enable;

  // Fill position. Space is what the current row can still take in the current segment, and
  // the two flags tell whether the row or the segment ends first.
  logic fill_active_q;
  logic fill_half_q;
  logic [COLUMN_W-1:0] row_q;
  logic [LANE_INDEX_W-1:0] lane_q;

  logic [BIT_INDEX_W-1:0] left_q;
  logic [LANE_INDEX_W-1:0] space_q;
  logic [LANE_INDEX_W-1:0] row_end_q;
  logic [BIT_INDEX_W-1:0] after_row_q;
  logic row_first_q;
  logic segment_first_q;
  logic parity_segment_q;
  logic repeat_phase_q;
  logic [LANE_INDEX_W-1:0] z_q;
  logic [COLUMN_W-1:0] parity_row_q;
  logic [BIT_INDEX_W-1:0] parity_length_q;
  logic [LANE_W-1:0] beat_position_q;
  llr_row_t row_data_q;
  logic fresh_q;

  // Segment starts, found when the codeword starts
  segment_start_t info_start_q;
  segment_start_t parity_start_q;
  segment_start_t info_start;
  segment_start_t parity_start;
  segment_start_t next_row;

  // Codeword start
  code_t code;
  logic [LANE_INDEX_W-1:0] z;
  logic start;

  // Step
  logic step;
  logic [LANE_W-1:0] available;
  logic [LANE_INDEX_W:0] beat_end;
  logic reach;
  logic [LANE_INDEX_W-1:0] take;
  logic beat_finish;
  logic row_finish;
  logic segment_finish;
  logic codeword_finish;
  logic leave_row;
  logic [ROTATE_W-1:0] rotate;
  llr_t [IN_LANES-1:0] beat_lanes;
  llr_t [IN_LANES-1:0] rotated;
  llr_row_t base;
  llr_row_t merged;
  logic capture;

  // Prefetch of the next row to repeat into
  logic prefetch_want_q;
  logic prefetch_ready_q;
  logic [COLUMN_W-1:0] prefetch_row_q;
  logic [COLUMN_W-1:0] successor;
  logic [COLUMN_W-1:0] prefetch_address;
  logic prefetch_issue;

  // Row write, one cycle after the step that leaves the row
  logic write_valid_q;
  logic write_half_q;
  logic [COLUMN_W-1:0] write_row_q;

  // Copy
  logic copy_active_q;
  logic copy_half_q;
  logic [COLUMN_W-1:0] copy_row_q;
  logic [BIT_INDEX_W-1:0] copy_base_q;
  logic [CORE_W-1:0] copy_core_q;
  logic copy_slot_q;
  decode_cfg_t copy_cfg_q;
  logic copy_last;
  logic [LANE_INDEX_W-1:0] short_low;
  logic [LANE_INDEX_W-1:0] short_high;
  logic [LANE_INDEX_W-1:0] punctured_low;
  logic [LANE_INDEX_W-1:0] copy_z;

  logic read_valid_s1;
  logic read_last_s1;
  logic read_half_s1;
  logic [COLUMN_W-1:0] read_row_s1;
  logic [CORE_W-1:0] read_core_s1;
  logic read_slot_s1;
  decode_cfg_t read_cfg_s1;
  decode_cfg_t load_cfg_q;
  logic [Z_MAX-1:0] short_mask_s1;
  logic [Z_MAX-1:0] zero_mask_s1;
  logic load_last_q;
  logic [CORE_W-1:0] load_core_q;
  llr_row_t load_row;

  // Lane position clamped to a row, for the copy's lane masks
  function automatic logic [LANE_INDEX_W-1:0] clamp_lane(logic [BIT_INDEX_W-1:0] position,
                                                         logic [BIT_INDEX_W-1:0] base_bit);
    logic signed [BIT_INDEX_W+1:0] offset;
    offset = $signed({2'b00, position}) - $signed({2'b00, base_bit});
    if (offset < 0) return '0;
    if (offset > (BIT_INDEX_W + 2)'(Z_MAX)) return LANE_INDEX_W'(Z_MAX);
    return LANE_INDEX_W'(offset);
  endfunction

  for (genvar h = 0; h < HALVES; h++) begin : g_free
    assign half_free[h] = half_state_q[h] == HALF_FREE;
  end

  assign buffer_framing_full  = (half_state_q[0] == HALF_FULL) && (half_state_q[1] == HALF_FULL);
  assign buffer_input_holding = !half_free[0] || !half_free[1];

  // Position of a segment's first row, for a segment of the given length
  function automatic segment_start_t segment_start(logic [BIT_INDEX_W-1:0] length,
                                                   logic [LANE_INDEX_W-1:0] row_lanes);
    segment_start_t start_value;
    start_value.left = length;
    start_value.space = (length < BIT_INDEX_W'(row_lanes)) ? LANE_INDEX_W'(length) : row_lanes;
    start_value.after_row = length - BIT_INDEX_W'(row_lanes);
    start_value.row_first = BIT_INDEX_W'(row_lanes) <= length;
    start_value.segment_first = length <= BIT_INDEX_W'(row_lanes);
    return start_value;
  endfunction

  // A codeword takes a free half in a cycle of its own, before its first beat is placed
  assign code = framing_buffer_cfg.code;
  assign z = LANE_INDEX_W'(code_z(code));
  assign start = framing_buffer_valid && framing_buffer_first && !fill_active_q &&
      (half_free[0] || half_free[1]) && !framing_buffer_abort && !regs_flush;
  assign info_start = segment_start(framing_buffer_info_length, z);
  assign parity_start = segment_start(framing_buffer_parity_length, z);
  assign next_row = segment_start(after_row_q, z_q);

  // A repeated row waits for its prefetched data
  assign step = framing_buffer_valid && fill_active_q && !framing_buffer_abort && !regs_flush &&
      (!fresh_q || prefetch_ready_q);

  // LLRs of this step
  assign available = framing_buffer_lanes - beat_position_q;
  assign beat_end = {1'b0, lane_q} + (LANE_INDEX_W + 1)'(available);
  assign reach = LANE_INDEX_W'(available) >= space_q;
  assign take = reach ? space_q : LANE_INDEX_W'(available);
  assign beat_finish = LANE_INDEX_W'(available) <= space_q;
  assign row_finish = reach && row_first_q;
  assign segment_finish = reach && segment_first_q;
  assign codeword_finish = beat_finish && framing_buffer_last;
  assign leave_row = row_finish || segment_finish;
  assign buffer_framing_done = step && beat_finish;

  // An input of -128 is read as -127
  for (genvar i = 0; i < IN_LANES; i++) begin : g_clamp
    llr_t value;
    assign value = framing_buffer_data[i*LLR_W+:LLR_W];
    assign beat_lanes[i] = (value == llr_t'(-128)) ? llr_t'(-LLR_MAX) : value;
  end

  // Beat lane (lane - position) mod 32 lands on row lane j, the same for every j of this step
  assign rotate = ROTATE_W'(beat_position_q) - ROTATE_W'(lane_q);
  assign rotated = IN_DATA_W'({beat_lanes, beat_lanes} >> (int'(rotate) * LLR_W));

  assign base = fresh_q ? llr_row_t'(ram_read_data[fill_half_q]) : row_data_q;

  for (genvar j = 0; j < Z_MAX; j++) begin : g_merge
    logic covered;
    logic signed [SUM_W-1:0] sum;
    llr_t saturated;
    assign covered = step && (LANE_INDEX_W'(j) >= lane_q) &&
        ((LANE_INDEX_W + 1)'(j) < beat_end) && (LANE_INDEX_W'(j) < row_end_q);
    assign sum = SUM_W'(base[j]) + SUM_W'(rotated[j%IN_LANES]);
    assign saturated = (sum > SUM_HIGH) ? llr_t'(LLR_MAX) : (sum < SUM_LOW) ? llr_t'(-LLR_MAX) :
        llr_t'(sum);
    assign merged[j] = !covered ? base[j] : repeat_phase_q ? saturated : rotated[j%IN_LANES];
  end

  assign capture = fresh_q && prefetch_ready_q;

  always_ff @(posedge clk) begin
    if (step || capture) row_data_q <= merged;
  end

  // Position after the step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_half_q <= 1'b0;
      beat_position_q <= '0;
      fresh_q <= 1'b0;
    end else if (regs_flush || framing_buffer_abort) begin
      fill_active_q <= 1'b0;
      beat_position_q <= '0;
      fresh_q <= 1'b0;
    end else if (start) begin
      fill_active_q <= 1'b1;
      fill_half_q <= !half_free[0];
      beat_position_q <= '0;
      fresh_q <= 1'b0;
    end else if (step) begin
      fill_active_q <= !codeword_finish;
      beat_position_q <= beat_finish ? '0 : beat_position_q + LANE_W'(take);
      fresh_q <= leave_row && !codeword_finish && (repeat_phase_q || segment_finish && (
          parity_segment_q || parity_length_q == '0));
    end else if (capture) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      z_q <= z;
      parity_row_q <= COLUMN_W'(code_info_columns(code));
      parity_length_q <= framing_buffer_parity_length;
      info_start_q <= info_start;
      parity_start_q <= parity_start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      row_q <= '0;
      lane_q <= '0;
      {left_q, space_q, after_row_q, row_first_q, segment_first_q} <= info_start;
      row_end_q <= info_start.space;
      parity_segment_q <= 1'b0;
      repeat_phase_q <= 1'b0;
    end else if (step) begin
      if (segment_finish && !parity_segment_q && parity_length_q != '0) begin
        row_q <= parity_row_q;
        lane_q <= '0;
        {left_q, space_q, after_row_q, row_first_q, segment_first_q} <= parity_start_q;
        row_end_q <= parity_start_q.space;
        parity_segment_q <= 1'b1;
      end else if (segment_finish) begin
        row_q <= '0;
        lane_q <= '0;
        {left_q, space_q, after_row_q, row_first_q, segment_first_q} <= info_start_q;
        row_end_q <= info_start_q.space;
        parity_segment_q <= 1'b0;
        repeat_phase_q <= 1'b1;
      end else if (row_finish) begin
        row_q <= row_q + COLUMN_W'(1);
        lane_q <= '0;
        {left_q, space_q, after_row_q, row_first_q, segment_first_q} <= next_row;
        row_end_q <= next_row.space;
      end else begin
        lane_q  <= lane_q + take;
        left_q  <= left_q - BIT_INDEX_W'(take);
        space_q <= space_q - take;
      end
    end
  end

  // Row writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_valid_q <= 1'b0;
    else write_valid_q <= step && (leave_row || codeword_finish);
  end

  always_ff @(posedge clk) begin
    if (step) begin
      write_half_q <= fill_half_q;
      write_row_q  <= row_q;
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_write
    assign ram_write_enable[h] = write_valid_q && (write_half_q == 1'(h));
  end

  // Prefetch. Row 0 is read once the transmitted word has left it, and in the repetition each row
  // reads its successor when it takes its own data. A read of the row that is being written waits
  // a cycle, because the RAM returns undefined data then.
  assign successor = (left_q > BIT_INDEX_W'(z_q)) ? row_q + COLUMN_W'(1) :
      parity_segment_q ? '0 : parity_row_q;
  assign prefetch_address = capture ? successor : prefetch_row_q;
  assign prefetch_issue = fill_active_q && !(write_valid_q && write_half_q == fill_half_q &&
      write_row_q == prefetch_address) &&
      (capture || (prefetch_want_q && (repeat_phase_q || row_q != '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_want_q  <= 1'b0;
      prefetch_ready_q <= 1'b0;
      prefetch_row_q   <= '0;
    end else if (regs_flush || framing_buffer_abort) begin
      prefetch_want_q  <= 1'b0;
      prefetch_ready_q <= 1'b0;
    end else if (start) begin
      prefetch_want_q  <= framing_buffer_repeat;
      prefetch_ready_q <= 1'b0;
      prefetch_row_q   <= '0;
    end else if (step && codeword_finish) begin
      prefetch_want_q  <= 1'b0;
      prefetch_ready_q <= 1'b0;
    end else begin
      if (prefetch_issue) begin
        prefetch_want_q  <= 1'b0;
        prefetch_ready_q <= 1'b1;
        prefetch_row_q   <= prefetch_address;
      end else if (capture) begin
        prefetch_want_q  <= 1'b1;
        prefetch_ready_q <= 1'b0;
        prefetch_row_q   <= successor;
      end
    end
  end

  // Half states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q <= {HALVES{HALF_FREE}};
    end else if (regs_flush) begin
      half_state_q <= {HALVES{HALF_FREE}};
    end else begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (framing_buffer_abort && fill_active_q && fill_half_q == 1'(h)) begin
          half_state_q[h] <= HALF_FREE;
        end else if (step && fill_half_q == 1'(h) && codeword_finish) begin
          half_state_q[h] <= HALF_FULL;
        end else if (start && !half_free[0] == 1'(h)) begin
          half_state_q[h] <= HALF_FILL;
        end else if (copy_last && copy_half_q == 1'(h)) begin
          half_state_q[h] <= HALF_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (start && !half_free[0] == 1'(h)) begin
        half_info_end_q[h] <= framing_buffer_info_length;
        half_info_bits_q[h] <= BIT_INDEX_W'(code_k(code));
        half_parity_end_q[h] <= BIT_INDEX_W'(code_k(code)) + framing_buffer_parity_length;
        half_z_q[h] <= LANE_INDEX_W'(code_z(code));
      end
    end
  end

  // Complete codewords
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_input_push <= 1'b0;
    else buffer_input_push <= step && codeword_finish;
  end

  always_ff @(posedge clk) begin
    if (step && codeword_finish) begin
      buffer_input_half <= fill_half_q;
      buffer_input_meta <= framing_buffer_meta;
      buffer_input_cfg  <= framing_buffer_cfg;
    end
  end

  // Copy, one row a cycle
  assign copy_last = copy_active_q && (copy_row_q == COLUMN_W'(ROWS - 1));
  assign buffer_input_copy_idle = !copy_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_row_q <= '0;
      copy_base_q <= '0;
    end else if (regs_flush) begin
      copy_active_q <= 1'b0;
    end else if (input_buffer_copy) begin
      copy_active_q <= 1'b1;
      copy_row_q <= '0;
      copy_base_q <= '0;
    end else if (copy_active_q) begin
      copy_active_q <= !copy_last;
      copy_row_q <= copy_row_q + COLUMN_W'(1);
      copy_base_q <= copy_base_q + BIT_INDEX_W'(half_z_q[copy_half_q]);
    end
  end

  always_ff @(posedge clk) begin
    if (input_buffer_copy) begin
      copy_half_q <= input_buffer_copy_half;
      copy_core_q <= input_buffer_copy_core;
      copy_slot_q <= input_buffer_copy_slot;
      copy_cfg_q  <= input_buffer_copy_cfg;
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_read
    assign ram_read_enable[h] = (copy_active_q && copy_half_q == 1'(h)) ||
        (prefetch_issue && fill_half_q == 1'(h));
    assign ram_read_address[h] = (copy_active_q && copy_half_q == 1'(h)) ? copy_row_q :
        prefetch_address;
  end

  // Lane masks of the row being read: 127 in shortened lanes, 0 in punctured lanes and past Z
  assign short_low = clamp_lane(half_info_end_q[copy_half_q], copy_base_q);
  assign short_high = clamp_lane(half_info_bits_q[copy_half_q], copy_base_q);
  assign punctured_low = clamp_lane(half_parity_end_q[copy_half_q], copy_base_q);
  assign copy_z = half_z_q[copy_half_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_last_s1  <= 1'b0;
    end else begin
      read_valid_s1 <= copy_active_q && !regs_flush;
      read_last_s1  <= copy_last && !regs_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_active_q) begin
      read_half_s1 <= copy_half_q;
      read_row_s1  <= copy_row_q;
      read_core_s1 <= copy_core_q;
      read_slot_s1 <= copy_slot_q;
      read_cfg_s1  <= copy_cfg_q;
      for (int unsigned j = 0; j < Z_MAX; j++) begin
        short_mask_s1[j] <= (LANE_INDEX_W'(j) >= short_low) && (LANE_INDEX_W'(j) < short_high) &&
            (LANE_INDEX_W'(j) < copy_z);
        zero_mask_s1[j] <= (LANE_INDEX_W'(j) >= punctured_low) || (LANE_INDEX_W'(j) >= copy_z);
      end
    end
  end

  for (genvar j = 0; j < Z_MAX; j++) begin : g_lane
    llr_t value;
    assign value = ram_read_data[read_half_s1][j*LLR_W+:LLR_W];
    assign load_row[j] = zero_mask_s1[j] ? '0 : short_mask_s1[j] ? llr_t'(LLR_MAX) : value;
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

  // Buffer halves
  for (genvar h = 0; h < HALVES; h++) begin : g_ram
    lsd_ldpc_ram #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk          (clk),
        .read_enable  (ram_read_enable[h]),
        .read_address (ram_read_address[h]),
        .read_data    (ram_read_data[h]),
        .write_enable (ram_write_enable[h]),
        .write_address(write_row_q),
        .write_data   (row_data_q)
    );
  end

endmodule

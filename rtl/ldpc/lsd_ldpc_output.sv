// Output unit of the LDPC decoder
//
// We take the next done item from the dispatch, read the hard decision rows of its slot from its
// core into a bit buffer at the positions Z * column + lane, and cut that buffer into 128-bit
// beats as soon as the rows of each beat are in. Rows are read from the cycle the item is taken,
// and a beat may use the rows that arrive in its own cycle, so the first beat leaves as early as
// the read port allows. The beat register holds a stalled beat, and the slot is released when the
// last beat is taken.
module lsd_ldpc_output
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    // Consecutive rows that one read of the core returns, from the read column upward
    parameter  int unsigned READ_ROWS = 1,
    localparam int unsigned NUM_SLOTS = SLOTS_PER_CORE * NUM_CORES,
    localparam int unsigned SLOT_W    = 3
) (
    input logic clk,
    input logic rst_n,

    // Next item of the output rotation
    input  logic                        dispatch_output_valid,
    input  logic           [SLOT_W-1:0] dispatch_output_slot,
    input  item_meta_t                  dispatch_output_meta,
    input  decode_status_t              dispatch_output_status,
    output logic                        output_dispatch_release,
    output logic                        output_dispatch_sending,

    // Hard decision reads, broadcast to every core
    output logic                                    output_core_read_slot,
    output logic     [ COLUMN_W-1:0]                output_core_read_column,
    input  bit_row_t [NUM_CORES-1:0][READ_ROWS-1:0] core_output_read_bits,

    // Output stream
    output logic                  m_axis_bits_tvalid,
    input  logic                  m_axis_bits_tready,
    output logic [OUT_DATA_W-1:0] m_axis_bits_tdata,
    output logic                  m_axis_bits_tlast,
    output logic [OUT_USER_W-1:0] m_axis_bits_tuser,

    // Registers
    output logic output_regs_codeword,
    output logic output_regs_criterion_fail,
    output logic output_regs_job_end,
    output logic output_regs_sending,
    input  logic regs_flush
);

  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned MAX_BEATS = (K_MAX + OUT_DATA_W - 1) / OUT_DATA_W;
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_BEATS);
  localparam int unsigned BUFFER_W = MAX_BEATS * OUT_DATA_W;
  localparam int unsigned NUM_LENGTHS = 3;
  localparam int unsigned MAX_INFO_COLUMNS = 20;
  localparam logic [BIT_INDEX_W-1:0] BEAT_BITS = BIT_INDEX_W'(OUT_DATA_W);

  // Lifting size and read step of each length
  localparam int unsigned LENGTH_Z[NUM_LENGTHS] = '{27, 54, 81};

  function automatic logic [BIT_INDEX_W-1:0] read_step(input length_e length);
    case (length)
      LENGTH_648:  return BIT_INDEX_W'(READ_ROWS * LENGTH_Z[0]);
      LENGTH_1296: return BIT_INDEX_W'(READ_ROWS * LENGTH_Z[1]);
      default:     return BIT_INDEX_W'(READ_ROWS * LENGTH_Z[2]);
    endcase
  endfunction

  function automatic logic [NUM_LENGTHS-1:0] length_select(input length_e length);
    case (length)
      LENGTH_648:  return 3'b001;
      LENGTH_1296: return 3'b010;
      default:     return 3'b100;
    endcase
  endfunction

  // Item in progress
  item_meta_t item_meta_q;
  decode_status_t item_status_q;
  logic [CORE_W-1:0] item_core_q;
  logic item_local_slot_q;
  logic active_q;
  logic started_q;
  logic flushed_q;

  // Reads and arrivals
  logic [COLUMN_W-1:0] read_column_q;
  logic [BIT_INDEX_W-1:0] requested_bits_q;
  logic arrive_q;
  logic [COLUMN_W-1:0] arrive_column_q;
  logic [BIT_INDEX_W-1:0] loaded_bits_q;
  logic [BUFFER_W-1:0] buffer_q;

  // Beats
  logic forming_q;
  logic [BEAT_INDEX_W-1:0] beat_index_q;
  logic [BIT_INDEX_W-1:0] beat_end_q;
  logic [BIT_INDEX_W-1:0] remaining_q;
  logic tvalid_q;
  logic tlast_q;
  logic [OUT_DATA_W-1:0] tdata_q;
  out_user_t tuser_q;

  // Slot of the offered item
  logic [CORE_W-1:0] offer_core;
  logic offer_local_slot;

  always_comb begin
    offer_core = '0;
    offer_local_slot = 1'b0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (dispatch_output_slot == SLOT_W'(slot)) begin
        offer_core = CORE_W'(slot % NUM_CORES);
        offer_local_slot = 1'(slot / NUM_CORES);
      end
    end
  end

  // Control of this cycle
  logic handshake;
  logic release_item;
  logic accept;
  logic abort;
  logic read_issue;
  logic form;

  assign handshake = tvalid_q && m_axis_bits_tready;
  assign release_item = handshake && tlast_q;
  assign accept = !active_q && dispatch_output_valid && !regs_flush;

  // An item with no beat presented yet is dropped by a flush, like its slot
  assign abort = active_q && regs_flush && !started_q;

  // Item registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_meta_q <= '0;
      item_status_q <= '0;
      item_core_q <= '0;
      item_local_slot_q <= 1'b0;
    end else if (accept) begin
      item_meta_q <= dispatch_output_meta;
      item_status_q <= dispatch_output_status;
      item_core_q <= offer_core;
      item_local_slot_q <= offer_local_slot;
    end
  end

  logic active_enable;

  assign active_enable = accept || abort || release_item;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (active_enable) begin
      active_q <= accept;
    end
  end

  // Reads, the first in the cycle the item is taken
  logic [BIT_INDEX_W-1:0] offer_step;
  logic [BIT_INDEX_W-1:0] item_step;
  logic read_enable;

  assign offer_step = read_step(dispatch_output_meta.code.length);
  assign item_step = read_step(item_meta_q.code.length);

  assign read_issue = accept ? !dispatch_output_meta.marker :
      (active_q && !item_meta_q.marker && (requested_bits_q < item_meta_q.info_bits));
  assign read_enable = accept || read_issue;

  assign output_core_read_slot = active_q ? item_local_slot_q : offer_local_slot;
  assign output_core_read_column = active_q ? read_column_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_column_q <= '0;
      requested_bits_q <= '0;
    end else if (read_enable) begin
      read_column_q <= output_core_read_column + COLUMN_W'(READ_ROWS);
      requested_bits_q <= (accept ? '0 : requested_bits_q) + (accept ? offer_step : item_step);
    end
  end

  logic arrive_enable;

  assign arrive_enable = read_issue || arrive_q || abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
      arrive_column_q <= '0;
    end else if (arrive_enable) begin
      arrive_q <= read_issue && !abort;
      arrive_column_q <= output_core_read_column;
    end
  end

  // Rows of the item's core
  bit_row_t [READ_ROWS-1:0] arrive_rows;

  always_comb begin
    arrive_rows = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (item_core_q == CORE_W'(core)) begin
        arrive_rows = core_output_read_bits[core];
      end
    end
  end

  // Buffer writes
  //
  // Bit q of the buffer is codeword bit q, so for each lifting size it takes a fixed row and lane.
  // Reads step by READ_ROWS columns from column 0, so the row also fixes its place in the read.
  logic [NUM_LENGTHS-1:0] arrive_length;
  logic [BUFFER_W-1:0] write_mask;
  logic [BUFFER_W-1:0] write_data;
  logic [BUFFER_W-1:0] buffer_d;

  assign arrive_length = arrive_q ? length_select(item_meta_q.code.length) : '0;

  for (genvar position = 0; position < BUFFER_W; position++) begin : g_buffer_bit
    logic [NUM_LENGTHS-1:0] hit;
    logic [NUM_LENGTHS-1:0] value;

    for (genvar length = 0; length < NUM_LENGTHS; length++) begin : g_length
      localparam int unsigned Z = LENGTH_Z[length];
      localparam int unsigned ROW = position / Z;
      localparam int unsigned LANE = position % Z;
      localparam int unsigned FIRST_COLUMN = (ROW / READ_ROWS) * READ_ROWS;
      localparam int unsigned ELEMENT = ROW % READ_ROWS;

      if (ROW < MAX_INFO_COLUMNS) begin : g_used
        assign hit[length] = arrive_length[length] && (arrive_column_q == COLUMN_W'(FIRST_COLUMN));
        assign value[length] = arrive_rows[ELEMENT][LANE];
      end else begin : g_unused
        assign hit[length]   = 1'b0;
        assign value[length] = 1'b0;
      end
    end

    assign write_mask[position] = |hit;
    assign write_data[position] = |(hit & value);
  end

  assign buffer_d = (buffer_q & ~write_mask) | write_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
    end else if (arrive_q) begin
      buffer_q <= buffer_d;
    end
  end

  logic [BIT_INDEX_W-1:0] loaded_bits_d;
  logic loaded_enable;

  assign loaded_bits_d = loaded_bits_q + (arrive_q ? item_step : '0);
  assign loaded_enable = accept || arrive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_bits_q <= '0;
    end else if (loaded_enable) begin
      loaded_bits_q <= accept ? '0 : loaded_bits_d;
    end
  end

  // Beat formation, with the rows that arrive in this cycle
  logic beat_ready;
  logic beat_last;
  logic [OUT_COUNT_W-1:0] beat_count;
  logic [OUT_DATA_W-1:0] beat_window;
  logic [OUT_DATA_W-1:0] beat_mask;
  out_user_t beat_user;

  assign beat_ready = item_meta_q.marker || (loaded_bits_d >= beat_end_q) ||
      (loaded_bits_d >= item_meta_q.info_bits);
  assign form = active_q && forming_q && beat_ready && (!tvalid_q || m_axis_bits_tready) && !abort;

  assign beat_last = item_meta_q.marker || (remaining_q <= BEAT_BITS);
  assign beat_count = item_meta_q.marker ? '0 :
      (beat_last ? OUT_COUNT_W'(remaining_q) : OUT_COUNT_W'(OUT_DATA_W));

  always_comb begin
    beat_window = '0;
    for (int unsigned beat = 0; beat < MAX_BEATS; beat++) begin
      if (beat_index_q == BEAT_INDEX_W'(beat)) begin
        beat_window = buffer_d[beat*OUT_DATA_W+:OUT_DATA_W];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < OUT_DATA_W; lane++) begin
      beat_mask[lane] = lane < 32'(beat_count);
    end
  end

  // Status and flags go on the last beat only
  always_comb begin
    beat_user = '0;
    beat_user.job = item_meta_q.job;
    beat_user.valid_bits = beat_count;
    if (beat_last) begin
      beat_user.criterion = item_status_q.criterion;
      beat_user.iterations = item_status_q.iterations;
      beat_user.end_of_job = item_meta_q.end_of_job;
      beat_user.flushed = flushed_q || regs_flush;
      beat_user.framing_error = item_meta_q.framing_error;
      beat_user.config_error = item_meta_q.config_error;
    end
  end

  // Beat counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forming_q <= 1'b0;
      beat_index_q <= '0;
      beat_end_q <= '0;
      remaining_q <= '0;
    end else if (accept) begin
      forming_q <= 1'b1;
      beat_index_q <= '0;
      beat_end_q <= BEAT_BITS;
      remaining_q <= dispatch_output_meta.info_bits;
    end else if (form) begin
      forming_q <= !beat_last;
      beat_index_q <= beat_index_q + 1'b1;
      beat_end_q <= beat_end_q + BEAT_BITS;
      remaining_q <= remaining_q - BEAT_BITS;
    end
  end

  // Item progress on the stream
  logic started_enable;
  logic flushed_enable;

  assign started_enable = form || release_item;
  assign flushed_enable = accept || (active_q && started_q && regs_flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (started_enable) begin
      started_q <= !release_item;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else if (flushed_enable) begin
      flushed_q <= !accept;
    end
  end

  // Beat register
  logic tvalid_enable;

  assign tvalid_enable = form || handshake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
    end else if (tvalid_enable) begin
      tvalid_q <= form;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdata_q <= '0;
      tlast_q <= 1'b0;
      tuser_q <= '0;
    end else if (form) begin
      tdata_q <= beat_window & beat_mask;
      tlast_q <= beat_last;
      tuser_q <= beat_user;
    end
  end

  assign m_axis_bits_tvalid = tvalid_q;
  assign m_axis_bits_tdata = tdata_q;
  assign m_axis_bits_tlast = tlast_q;
  assign m_axis_bits_tuser = tuser_q;

  // Dispatch and registers
  assign output_dispatch_release = release_item;
  assign output_dispatch_sending = started_q;

  assign output_regs_codeword = release_item && !item_meta_q.marker;
  assign output_regs_criterion_fail = release_item && !item_meta_q.marker &&
      !item_status_q.criterion;
  assign output_regs_job_end = release_item && item_meta_q.end_of_job;
  assign output_regs_sending = started_q;

endmodule

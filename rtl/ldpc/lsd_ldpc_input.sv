// Input unit: job framing, rate matching, the two-codeword buffer and the copy into a slot
//
// Complete codewords and markers wait in a short item queue in input order. The head item claims
// the next slot of the rotation when the dispatch unit reports it free, and a codeword then starts
// its 24-row copy into that slot's core. A marker only claims the slot. The framing refuses beats
// while both buffer halves hold complete codewords, and while the items not yet claimed and those
// that the beats in flight can add leave the queue too little room for one more beat.
module lsd_ldpc_input
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned SLOT_W    = 3
) (
    input logic clk,
    input logic rst_n,
    input logic regs_flush,

    // LLR stream
    input  logic                 s_axis_llr_tvalid,
    output logic                 s_axis_llr_tready,
    input  logic [IN_DATA_W-1:0] s_axis_llr_tdata,
    input  logic                 s_axis_llr_tlast,
    input  logic [IN_USER_W-1:0] s_axis_llr_tuser,

    // Registers
    output logic       [JOB_W-1:0] input_regs_job,
    input  job_entry_t             regs_input_entry,
    output logic                   input_regs_framing_error,
    output logic                   input_regs_config_error,
    output logic                   input_regs_open,
    output logic                   input_regs_holding,

    // Dispatch
    input  logic                    dispatch_input_free,
    input  logic       [SLOT_W-1:0] dispatch_input_slot,
    output logic                    input_dispatch_claim,
    output item_meta_t              input_dispatch_meta,

    // Cores
    output logic        [NUM_CORES-1:0] input_core_load_valid,
    output logic                        input_core_load_slot,
    output logic        [ COLUMN_W-1:0] input_core_load_column,
    output llr_row_t                    input_core_load_row,
    output logic        [NUM_CORES-1:0] input_core_start_valid,
    output logic                        input_core_start_slot,
    output decode_cfg_t                 input_core_start_cfg
);

  localparam int unsigned OFFSET_W = 7;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned CORE_W = 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned COUNT_Q_W = 4;
  localparam int unsigned ITEMS_MAX = 3;

  typedef struct packed {
    logic        half;
    item_meta_t  meta;
    decode_cfg_t cfg;
  } queue_entry_t;

  // Framing to buffer
  logic framing_buffer_token;
  logic framing_buffer_valid;
  logic framing_buffer_first;
  logic framing_buffer_last;
  logic framing_buffer_abort;
  logic [OFFSET_W-1:0] framing_buffer_offset;
  logic [OFFSET_W-1:0] framing_buffer_end;
  logic [LANE_W-1:0] framing_buffer_wrap_lanes;
  logic [COLUMN_W-1:0] framing_buffer_row;
  logic framing_buffer_repeat;
  logic framing_buffer_advance;
  logic framing_buffer_wrap;
  logic [IN_DATA_W-1:0] framing_buffer_data;
  logic [IN_DATA_W-1:0] framing_buffer_wrap_data;
  logic [BIT_INDEX_W-1:0] framing_buffer_info_length;
  logic [BIT_INDEX_W-1:0] framing_buffer_parity_length;
  item_meta_t framing_buffer_meta;
  decode_cfg_t framing_buffer_cfg;
  logic framing_buffer_marker_before;
  item_meta_t framing_buffer_before_meta;
  logic framing_buffer_marker_after;
  item_meta_t framing_buffer_after_meta;
  logic buffer_framing_busy;
  logic buffer_framing_full;
  logic buffer_framing_one_full;

  // Items
  logic input_framing_marker_room;
  logic input_framing_beat_room;
  logic [1:0] framing_input_items;
  logic [2:0] framing_input_pending;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic framing_input_marker_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic buffer_input_before;
  item_meta_t buffer_input_before_meta;
  logic buffer_input_push;
  logic buffer_input_half;
  item_meta_t buffer_input_meta;
  decode_cfg_t buffer_input_cfg;
  logic buffer_input_after;
  item_meta_t buffer_input_after_meta;
  logic buffer_input_holding;
  logic buffer_input_copy_idle;

  // Item queue, and the items decided but not yet claimed
  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_W-1:0] queue_read_q;
  logic [QUEUE_W-1:0] queue_write_q;
  logic [COUNT_Q_W-1:0] queue_count_q;
  logic [COUNT_Q_W-1:0] occupancy_q;
  logic [COUNT_Q_W-1:0] occupancy_d;
  logic beat_room_q;
  logic beat_room_d;
  logic [ITEMS_MAX-1:0] push_valid;
  queue_entry_t [ITEMS_MAX-1:0] push_entry;
  logic [ITEMS_MAX-1:0][QUEUE_W-1:0] push_index;
  logic [1:0] push_count;
  queue_entry_t head;
  logic claim;

  // Slot of the claim
  logic local_slot;
  logic [CORE_W-1:0] core;

  lsd_ldpc_framing u_framing (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_flush                  (regs_flush),
      .s_axis_llr_tvalid           (s_axis_llr_tvalid),
      .s_axis_llr_tready           (s_axis_llr_tready),
      .s_axis_llr_tdata            (s_axis_llr_tdata),
      .s_axis_llr_tlast            (s_axis_llr_tlast),
      .s_axis_llr_tuser            (s_axis_llr_tuser),
      .input_regs_job              (input_regs_job),
      .regs_input_entry            (regs_input_entry),
      .input_regs_framing_error    (input_regs_framing_error),
      .input_regs_config_error     (input_regs_config_error),
      .input_regs_open             (input_regs_open),
      .framing_buffer_token        (framing_buffer_token),
      .framing_buffer_valid        (framing_buffer_valid),
      .framing_buffer_first        (framing_buffer_first),
      .framing_buffer_last         (framing_buffer_last),
      .framing_buffer_abort        (framing_buffer_abort),
      .framing_buffer_offset       (framing_buffer_offset),
      .framing_buffer_end          (framing_buffer_end),
      .framing_buffer_wrap_lanes   (framing_buffer_wrap_lanes),
      .framing_buffer_row          (framing_buffer_row),
      .framing_buffer_repeat       (framing_buffer_repeat),
      .framing_buffer_advance      (framing_buffer_advance),
      .framing_buffer_wrap         (framing_buffer_wrap),
      .framing_buffer_data         (framing_buffer_data),
      .framing_buffer_wrap_data    (framing_buffer_wrap_data),
      .framing_buffer_info_length  (framing_buffer_info_length),
      .framing_buffer_parity_length(framing_buffer_parity_length),
      .framing_buffer_meta         (framing_buffer_meta),
      .framing_buffer_cfg          (framing_buffer_cfg),
      .framing_buffer_marker_before(framing_buffer_marker_before),
      .framing_buffer_before_meta  (framing_buffer_before_meta),
      .framing_buffer_marker_after (framing_buffer_marker_after),
      .framing_buffer_after_meta   (framing_buffer_after_meta),
      .buffer_framing_busy         (buffer_framing_busy),
      .buffer_framing_full         (buffer_framing_full),
      .buffer_framing_one_full     (buffer_framing_one_full),
      .input_framing_marker_room   (input_framing_marker_room),
      .input_framing_beat_room     (input_framing_beat_room),
      .framing_input_items         (framing_input_items),
      .framing_input_pending       (framing_input_pending)
  );

  lsd_ldpc_input_buffer #(
      .NUM_CORES(NUM_CORES)
  ) u_buffer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_flush                  (regs_flush),
      .framing_buffer_token        (framing_buffer_token),
      .framing_buffer_valid        (framing_buffer_valid),
      .framing_buffer_first        (framing_buffer_first),
      .framing_buffer_last         (framing_buffer_last),
      .framing_buffer_abort        (framing_buffer_abort),
      .framing_buffer_offset       (framing_buffer_offset),
      .framing_buffer_end          (framing_buffer_end),
      .framing_buffer_wrap_lanes   (framing_buffer_wrap_lanes),
      .framing_buffer_row          (framing_buffer_row),
      .framing_buffer_repeat       (framing_buffer_repeat),
      .framing_buffer_advance      (framing_buffer_advance),
      .framing_buffer_wrap         (framing_buffer_wrap),
      .framing_buffer_data         (framing_buffer_data),
      .framing_buffer_wrap_data    (framing_buffer_wrap_data),
      .framing_buffer_info_length  (framing_buffer_info_length),
      .framing_buffer_parity_length(framing_buffer_parity_length),
      .framing_buffer_meta         (framing_buffer_meta),
      .framing_buffer_cfg          (framing_buffer_cfg),
      .framing_buffer_marker_before(framing_buffer_marker_before),
      .framing_buffer_before_meta  (framing_buffer_before_meta),
      .framing_buffer_marker_after (framing_buffer_marker_after),
      .framing_buffer_after_meta   (framing_buffer_after_meta),
      .buffer_framing_busy         (buffer_framing_busy),
      .buffer_framing_full         (buffer_framing_full),
      .buffer_framing_one_full     (buffer_framing_one_full),
      .buffer_input_before         (buffer_input_before),
      .buffer_input_before_meta    (buffer_input_before_meta),
      .buffer_input_push           (buffer_input_push),
      .buffer_input_half           (buffer_input_half),
      .buffer_input_meta           (buffer_input_meta),
      .buffer_input_cfg            (buffer_input_cfg),
      .buffer_input_after          (buffer_input_after),
      .buffer_input_after_meta     (buffer_input_after_meta),
      .buffer_input_holding        (buffer_input_holding),
      .input_buffer_copy           (claim && !head.meta.marker),
      .input_buffer_copy_half      (head.half),
      .input_buffer_copy_core      (core),
      .input_buffer_copy_slot      (local_slot),
      .input_buffer_copy_cfg       (head.cfg),
      .buffer_input_copy_idle      (buffer_input_copy_idle),
      .input_core_load_valid       (input_core_load_valid),
      .input_core_load_slot        (input_core_load_slot),
      .input_core_load_column      (input_core_load_column),
      .input_core_load_row         (input_core_load_row),
      .input_core_start_valid      (input_core_start_valid),
      .input_core_start_slot       (input_core_start_slot),
      .input_core_start_cfg        (input_core_start_cfg)
  );

  // Item queue. One beat can end the previous job with a marker, complete a codeword and end its
  // own job with a marker, so up to three items go in together, in that order.
  assign framing_input_marker_valid = buffer_input_before || buffer_input_after;
  assign push_valid = {buffer_input_after, buffer_input_push, buffer_input_before};
  assign push_entry[0] = '{half: 1'b0, meta: buffer_input_before_meta, cfg: '0};
  assign push_entry[1] = '{
          half: buffer_input_half,
          meta: buffer_input_meta,
          cfg: buffer_input_cfg
      };
  assign push_entry[2] = '{half: 1'b0, meta: buffer_input_after_meta, cfg: '0};
  assign push_index[0] = queue_write_q;
  assign push_index[1] = queue_write_q + QUEUE_W'(push_valid[0]);
  assign push_index[2] = push_index[1] + QUEUE_W'(push_valid[1]);
  assign push_count = 2'(push_valid[0]) + 2'(push_valid[1]) + 2'(push_valid[2]);
  assign head = queue_q[queue_read_q];

  // Every item decided at the framing is counted until its claim, and a beat is decided only
  // while the queue has room for all three items it can bring. A beat is taken only while the
  // queue also has room for the items that the beats ahead of it add, so a beat never waits for
  // room. That room is registered from the next-state counts, to keep tready short.
  assign input_framing_marker_room = occupancy_q <= COUNT_Q_W'(QUEUE_DEPTH - ITEMS_MAX);
  assign input_framing_beat_room = beat_room_q;

  assign claim = (queue_count_q != '0) && dispatch_input_free && !regs_flush &&
      (head.meta.marker || buffer_input_copy_idle);

  assign occupancy_d = occupancy_q + COUNT_Q_W'(framing_input_items) - COUNT_Q_W'(claim);
  assign beat_room_d = occupancy_d + COUNT_Q_W'(framing_input_pending) <=
      COUNT_Q_W'(QUEUE_DEPTH - ITEMS_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      occupancy_q   <= '0;
      beat_room_q   <= 1'b1;
    end else if (regs_flush) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      occupancy_q   <= '0;
      beat_room_q   <= 1'b1;
    end else begin
      queue_write_q <= queue_write_q + QUEUE_W'(push_count);
      if (claim) queue_read_q <= queue_read_q + QUEUE_W'(1);
      queue_count_q <= queue_count_q + COUNT_Q_W'(push_count) - COUNT_Q_W'(claim);
      occupancy_q   <= occupancy_d;
      beat_room_q   <= beat_room_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < ITEMS_MAX; i++) begin
      if (push_valid[i]) queue_q[push_index[i]] <= push_entry[i];
    end
  end

  // Global slot g sits in core g mod NUM_CORES as local slot g / NUM_CORES
  assign local_slot = dispatch_input_slot >= SLOT_W'(NUM_CORES);
  assign core = local_slot ? CORE_W'(dispatch_input_slot - SLOT_W'(NUM_CORES)) :
      CORE_W'(dispatch_input_slot);

  assign input_dispatch_claim = claim;
  assign input_dispatch_meta = head.meta;

  assign input_regs_holding = buffer_input_holding || (queue_count_q != '0);

endmodule

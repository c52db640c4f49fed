// Input unit: job framing, rate matching, the two-codeword buffer and the copy into a slot
//
// Complete codewords and markers wait in a short item queue in input order. The head item claims
// the next slot of the rotation when the dispatch unit reports it free, and a codeword then starts
// its 24-row copy into that slot's core. A marker only claims the slot. Markers keep two queue
// entries free for the codewords that the buffer halves can still complete.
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

  localparam int unsigned LANE_W = 6;
  localparam int unsigned CORE_W = 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned COUNT_Q_W = 4;

  typedef struct packed {
    logic        half;
    item_meta_t  meta;
    decode_cfg_t cfg;
  } queue_entry_t;

  // Framing to buffer
  logic framing_buffer_valid;
  logic [IN_DATA_W-1:0] framing_buffer_data;
  logic [LANE_W-1:0] framing_buffer_lanes;
  logic framing_buffer_first;
  logic framing_buffer_last;
  logic [BIT_INDEX_W-1:0] framing_buffer_info_length;
  logic [BIT_INDEX_W-1:0] framing_buffer_parity_length;
  logic framing_buffer_repeat;
  item_meta_t framing_buffer_meta;
  decode_cfg_t framing_buffer_cfg;
  logic buffer_framing_done;
  logic framing_buffer_abort;
  logic buffer_framing_full;

  // Items
  logic framing_input_marker_valid;
  item_meta_t framing_input_marker_meta;
  logic input_framing_marker_room;
  logic buffer_input_push;
  logic buffer_input_half;
  item_meta_t buffer_input_meta;
  decode_cfg_t buffer_input_cfg;
  logic buffer_input_holding;
  logic buffer_input_copy_idle;

  // Item queue
  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_W-1:0] queue_read_q;
  logic [QUEUE_W-1:0] queue_write_q;
  logic [COUNT_Q_W-1:0] queue_count_q;
  logic [COUNT_Q_W-1:0] queue_occupancy;
  logic queue_push;
  queue_entry_t queue_push_entry;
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
      .framing_buffer_valid        (framing_buffer_valid),
      .framing_buffer_data         (framing_buffer_data),
      .framing_buffer_lanes        (framing_buffer_lanes),
      .framing_buffer_first        (framing_buffer_first),
      .framing_buffer_last         (framing_buffer_last),
      .framing_buffer_info_length  (framing_buffer_info_length),
      .framing_buffer_parity_length(framing_buffer_parity_length),
      .framing_buffer_repeat       (framing_buffer_repeat),
      .framing_buffer_meta         (framing_buffer_meta),
      .framing_buffer_cfg          (framing_buffer_cfg),
      .buffer_framing_done         (buffer_framing_done),
      .framing_buffer_abort        (framing_buffer_abort),
      .buffer_framing_full         (buffer_framing_full),
      .input_framing_marker_room   (input_framing_marker_room),
      .framing_input_marker_valid  (framing_input_marker_valid),
      .framing_input_marker_meta   (framing_input_marker_meta)
  );

  lsd_ldpc_input_buffer #(
      .NUM_CORES(NUM_CORES)
  ) u_buffer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_flush                  (regs_flush),
      .framing_buffer_valid        (framing_buffer_valid),
      .framing_buffer_data         (framing_buffer_data),
      .framing_buffer_lanes        (framing_buffer_lanes),
      .framing_buffer_first        (framing_buffer_first),
      .framing_buffer_last         (framing_buffer_last),
      .framing_buffer_info_length  (framing_buffer_info_length),
      .framing_buffer_parity_length(framing_buffer_parity_length),
      .framing_buffer_repeat       (framing_buffer_repeat),
      .framing_buffer_meta         (framing_buffer_meta),
      .framing_buffer_cfg          (framing_buffer_cfg),
      .buffer_framing_done         (buffer_framing_done),
      .framing_buffer_abort        (framing_buffer_abort),
      .buffer_framing_full         (buffer_framing_full),
      .buffer_input_push           (buffer_input_push),
      .buffer_input_half           (buffer_input_half),
      .buffer_input_meta           (buffer_input_meta),
      .buffer_input_cfg            (buffer_input_cfg),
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

  // Item queue. A codeword and a marker never push in the same cycle, because a marker is issued
  // only while the framing holds back the beats behind it.
  assign queue_push = buffer_input_push || framing_input_marker_valid;
  assign queue_push_entry = buffer_input_push ?
      '{half: buffer_input_half, meta: buffer_input_meta, cfg: buffer_input_cfg} :
      '{half: 1'b0, meta: framing_input_marker_meta, cfg: '0};
  assign queue_occupancy = queue_count_q + COUNT_Q_W'(buffer_input_push) +
      COUNT_Q_W'(framing_input_marker_valid);
  assign input_framing_marker_room = queue_occupancy <= COUNT_Q_W'(QUEUE_DEPTH - 3);
  assign head = queue_q[queue_read_q];

  assign claim = (queue_count_q != '0) && dispatch_input_free && !regs_flush &&
      (head.meta.marker || buffer_input_copy_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (regs_flush) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + QUEUE_W'(1);
      if (claim) queue_read_q <= queue_read_q + QUEUE_W'(1);
      queue_count_q <= queue_count_q + COUNT_Q_W'(queue_push) - COUNT_Q_W'(claim);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_write_q] <= queue_push_entry;
  end

  // Global slot g sits in core g mod NUM_CORES as local slot g / NUM_CORES
  assign local_slot = dispatch_input_slot >= SLOT_W'(NUM_CORES);
  assign core = local_slot ? CORE_W'(dispatch_input_slot - SLOT_W'(NUM_CORES)) :
      CORE_W'(dispatch_input_slot);

  assign input_dispatch_claim = claim;
  assign input_dispatch_meta = head.meta;

  assign input_regs_holding = buffer_input_holding || (queue_count_q != '0);

endmodule

// Assertions for the output unit and m_axis_bits of the LDPC decoder, bound beside the unit
module lsd_ldpc_output_checker
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned SLOT_W = 3
) (
    input logic clk,
    // The reset checks sample rst_n on the clock on purpose
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input logic                        dispatch_output_valid,
    input logic           [SLOT_W-1:0] dispatch_output_slot,
    input item_meta_t                  dispatch_output_meta,
    input decode_status_t              dispatch_output_status,
    input logic                        output_dispatch_release,
    input logic                        output_dispatch_sending,

    // Core reads
    input logic [COLUMN_W-1:0] output_core_read_column,

    // Stream
    input logic                  m_axis_bits_tvalid,
    input logic                  m_axis_bits_tready,
    input logic [OUT_DATA_W-1:0] m_axis_bits_tdata,
    input logic                  m_axis_bits_tlast,
    input logic [OUT_USER_W-1:0] m_axis_bits_tuser,

    // Registers
    input logic output_regs_codeword,
    input logic output_regs_criterion_fail,
    input logic output_regs_job_end,
    input logic output_regs_sending,
    input logic regs_flush
);

  localparam int unsigned BEAT_COUNT_W = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  out_user_t user;
  logic handshake;
  logic [BIT_INDEX_W-1:0] item_bits;
  logic [BEAT_COUNT_W-1:0] item_beats;
  logic [OUT_DATA_W-1:0] beat_mask;

  assign user = out_user_t'(m_axis_bits_tuser);
  assign handshake = m_axis_bits_tvalid && m_axis_bits_tready;
  assign item_bits = dispatch_output_meta.info_bits;
  assign item_beats = dispatch_output_meta.marker ? BEAT_COUNT_W'(1) :
      BEAT_COUNT_W'((item_bits + BIT_INDEX_W'(OUT_DATA_W - 1)) >> 7);

  always_comb begin
    for (int unsigned lane = 0; lane < OUT_DATA_W; lane++) begin
      beat_mask[lane] = lane < 32'(user.valid_bits);
    end
  end

  // Beats of the item so far, and whether a flush came while it was being sent
  logic [BEAT_COUNT_W-1:0] beats_taken_q;
  logic flush_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_taken_q <= '0;
    end else if (handshake) begin
      beats_taken_q <= m_axis_bits_tlast ? '0 : beats_taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen_q <= 1'b0;
    end else if (output_dispatch_release || (regs_flush && output_dispatch_sending)) begin
      flush_seen_q <= !output_dispatch_release;
    end
  end

  // Previous cycle
  logic stall_past_q;
  logic sending_past_q;
  logic release_past_q;
  logic [OUT_DATA_W+OUT_USER_W:0] beat_past_q;

  always_ff @(posedge clk) begin
    stall_past_q <= m_axis_bits_tvalid && !m_axis_bits_tready;
    sending_past_q <= output_dispatch_sending;
    release_past_q <= output_dispatch_release;
    beat_past_q <= {m_axis_bits_tdata, m_axis_bits_tuser, m_axis_bits_tlast};
  end

  // AXI4-Stream
  a_valid_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_bits_tvalid);

  a_valid_held :
  assert property (stall_past_q |-> m_axis_bits_tvalid);

  a_beat_stable :
  assert property (stall_past_q |->
                   {m_axis_bits_tdata, m_axis_bits_tuser, m_axis_bits_tlast} == beat_past_q);

  // Beat contents
  a_reserved_zero :
  assert property (m_axis_bits_tvalid |-> user.reserved == '0);

  a_full_beat :
  assert property (m_axis_bits_tvalid && !m_axis_bits_tlast |->
                   (user.valid_bits == OUT_COUNT_W'(OUT_DATA_W)) && !user.criterion &&
                   (user.iterations == '0) && !user.end_of_job && !user.flushed &&
                   !user.framing_error && !user.config_error);

  a_valid_bits_range :
  assert property (m_axis_bits_tvalid |-> user.valid_bits <= OUT_COUNT_W'(OUT_DATA_W));

  a_tail_zero :
  assert property (m_axis_bits_tvalid |-> (m_axis_bits_tdata & ~beat_mask) == '0);

  // The beat belongs to the item at the output pointer
  a_beat_of_item :
  assert property (m_axis_bits_tvalid |-> dispatch_output_valid && output_dispatch_sending &&
                   (user.job == dispatch_output_meta.job));

  a_last_beat_count :
  assert property (m_axis_bits_tvalid |->
                   m_axis_bits_tlast == (beats_taken_q + 1'b1 == item_beats));

  a_last_beat_bits :
  assert property (m_axis_bits_tvalid && m_axis_bits_tlast |->
                   user.valid_bits == (dispatch_output_meta.marker ? '0 :
                   OUT_COUNT_W'(item_bits - BIT_INDEX_W'(beats_taken_q) * 11'd128)));

  a_last_beat_status :
  assert property (m_axis_bits_tvalid && m_axis_bits_tlast |->
                   (user.criterion == dispatch_output_status.criterion) &&
                   (user.iterations == dispatch_output_status.iterations) &&
                   (user.end_of_job == dispatch_output_meta.end_of_job) &&
                   (user.framing_error == dispatch_output_meta.framing_error) &&
                   (user.config_error == dispatch_output_meta.config_error));

  a_flushed_after_flush :
  assert property (m_axis_bits_tvalid && user.flushed |-> flush_seen_q);

  // Sending runs from the first beat to the release
  a_release_on_last :
  assert property (output_dispatch_release == (handshake && m_axis_bits_tlast));

  a_sending_held :
  assert property (sending_past_q && !release_past_q |-> output_dispatch_sending);

  a_valid_while_sending :
  assert property (m_axis_bits_tvalid |-> output_dispatch_sending);

  a_status_sending :
  assert property (output_regs_sending == output_dispatch_sending);

  // Register events
  a_codeword_event :
  assert property (output_regs_codeword ==
                   (output_dispatch_release && !dispatch_output_meta.marker));

  a_criterion_event :
  assert property (output_regs_criterion_fail |-> output_regs_codeword &&
                   !dispatch_output_status.criterion);

  a_job_end_event :
  assert property (output_regs_job_end ==
                   (output_dispatch_release && dispatch_output_meta.end_of_job));

  // Reads stay inside the block columns
  a_read_column :
  assert property (output_core_read_column < COLUMN_W'(BLOCK_COLUMNS));

  logic unused_inputs;
  assign unused_inputs = ^{dispatch_output_slot, dispatch_output_meta.code};

endmodule

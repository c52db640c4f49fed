// Assertions on the item flow of the LDPC decoder, from the claims to m_axis_bits, bound in the top
module lsd_ldpc_flow_checker
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned NUM_SLOTS = SLOTS_PER_CORE * NUM_CORES,
    localparam int unsigned SLOT_W    = 3,
    localparam int unsigned CORE_W    = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk,
    // The checks share rst_n with the units' asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic regs_flush,

    // Claims and copies
    input logic                       input_dispatch_claim,
    input item_meta_t                 input_dispatch_meta,
    input logic       [   SLOT_W-1:0] dispatch_input_slot,
    input logic       [NUM_CORES-1:0] input_core_load_valid,
    input logic                       input_core_load_slot,
    input logic       [NUM_CORES-1:0] input_core_start_valid,
    input logic                       input_core_start_slot,

    // Done reports
    input logic           [NUM_CORES-1:0] core_dispatch_done_valid,
    input logic           [NUM_CORES-1:0] core_dispatch_done_slot,
    input decode_status_t [NUM_CORES-1:0] core_dispatch_done_status,

    // Item of the output unit, or the one it takes in this cycle
    input logic              output_active,
    input logic              output_accept,
    input logic [CORE_W-1:0] output_item_core,
    input logic              output_item_local_slot,
    input logic [CORE_W-1:0] output_offer_core,
    input logic              output_offer_local_slot,

    // Stream
    input logic                  m_axis_bits_tvalid,
    input logic                  m_axis_bits_tready,
    input logic                  m_axis_bits_tlast,
    input logic [OUT_USER_W-1:0] m_axis_bits_tuser
);

  localparam int unsigned NUMBER_W = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [SLOT_W-1:0] global_slot(input logic [CORE_W-1:0] core,
                                                    input logic local_slot);
    return SLOT_W'(32'(local_slot) * NUM_CORES + 32'(core));
  endfunction

  // Stream events
  out_user_t user;
  logic handshake;
  logic item_leaves;

  assign user = out_user_t'(m_axis_bits_tuser);
  assign handshake = m_axis_bits_tvalid && m_axis_bits_tready;
  assign item_leaves = handshake && m_axis_bits_tlast;

  // An item whose first beat has been presented survives a flush
  logic streaming_q;
  logic survivor;

  assign survivor = (streaming_q || m_axis_bits_tvalid) && !item_leaves;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
    end else begin
      streaming_q <= survivor;
    end
  end

  // Slot of each load, start and done report, and of the output unit's item
  logic [NUM_SLOTS-1:0] load_here;
  logic [NUM_SLOTS-1:0] start_here;
  logic [NUM_SLOTS-1:0] done_here;
  logic [NUM_SLOTS-1:0] fill_select;
  logic [NUM_SLOTS-1:0] read_select;
  logic [SLOT_W-1:0] read_slot;

  always_comb begin
    if (output_active) begin
      read_slot = global_slot(output_item_core, output_item_local_slot);
    end else begin
      read_slot = global_slot(output_offer_core, output_offer_local_slot);
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_events
    localparam int unsigned CORE = slot % NUM_CORES;
    localparam logic LOCAL_SLOT = 1'(slot / NUM_CORES);

    assign load_here[slot] = input_core_load_valid[CORE] && (input_core_load_slot == LOCAL_SLOT);
    assign start_here[slot] = input_core_start_valid[CORE] && (input_core_start_slot == LOCAL_SLOT);
    assign done_here[slot] = core_dispatch_done_valid[CORE] &&
        (core_dispatch_done_slot[CORE] == LOCAL_SLOT);
    assign fill_select[slot] = dispatch_input_slot == SLOT_W'(slot);
    assign read_select[slot] = (output_active || output_accept) && (read_slot == SLOT_W'(slot));
  end

  // Slots that decode, from the start to the done report
  logic [NUM_SLOTS-1:0] decoding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q <= '0;
    end else if (regs_flush) begin
      decoding_q <= '0;
    end else begin
      decoding_q <= (decoding_q & ~done_here) | start_here;
    end
  end

  // Items in claim order, each numbered at its claim. A flush keeps only the item being sent,
  // and numbering goes on behind it.
  logic claim_now;
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] done_q;
  logic [NUM_SLOTS-1:0][NUMBER_W-1:0] number_q;
  item_meta_t [NUM_SLOTS-1:0] claimed_meta_q;
  decode_status_t [NUM_SLOTS-1:0] status_q;
  logic [NUMBER_W-1:0] issue_q;
  logic [NUMBER_W-1:0] oldest_q;
  logic [NUM_SLOTS-1:0] oldest_select;
  logic oldest_found;
  logic oldest_done;
  item_meta_t oldest_meta;
  decode_status_t oldest_status;

  assign claim_now = input_dispatch_claim && !regs_flush;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_oldest
    assign oldest_select[slot] = held_q[slot] && (number_q[slot] == oldest_q);
  end

  always_comb begin
    oldest_meta   = '0;
    oldest_status = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (oldest_select[slot]) begin
        oldest_meta   = claimed_meta_q[slot];
        oldest_status = status_q[slot];
      end
    end
  end

  assign oldest_found = oldest_select != '0;
  assign oldest_done  = (oldest_select & done_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      done_q <= '0;
      number_q <= '0;
      claimed_meta_q <= '0;
      status_q <= '0;
      issue_q <= '0;
      oldest_q <= '0;
    end else if (regs_flush) begin
      held_q <= survivor ? oldest_select : '0;
      if (survivor && oldest_found) begin
        issue_q <= oldest_q + 1'b1;
      end else begin
        oldest_q <= issue_q;
      end
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        if (claim_now && fill_select[slot]) begin
          held_q[slot] <= 1'b1;
          done_q[slot] <= input_dispatch_meta.marker;
          number_q[slot] <= issue_q;
          claimed_meta_q[slot] <= input_dispatch_meta;
          status_q[slot] <= '0;
        end else if (item_leaves && oldest_select[slot]) begin
          held_q[slot] <= 1'b0;
        end
        if (done_here[slot]) begin
          done_q[slot]   <= 1'b1;
          status_q[slot] <= core_dispatch_done_status[slot%NUM_CORES];
        end
      end
      if (claim_now) issue_q <= issue_q + 1'b1;
      if (item_leaves && oldest_found) oldest_q <= oldest_q + 1'b1;
    end
  end

  // Order: every item that leaves is the oldest one still to leave, so none is lost, repeated or
  // passed, also across a flush
  a_leave_in_order :
  assert property (item_leaves |-> oldest_found && (user.job == oldest_meta.job) &&
                   (user.end_of_job == oldest_meta.end_of_job) &&
                   (user.framing_error == oldest_meta.framing_error) &&
                   (user.config_error == oldest_meta.config_error));

  // Its status is the one its core reported, zero for a marker
  a_leave_status :
  assert property (item_leaves && oldest_found |->
                   (user.criterion == oldest_status.criterion) &&
                   (user.iterations == oldest_status.iterations));

  // No row is loaded and no start given into a slot that decodes or is read out
  a_load_idle :
  assert property (!regs_flush |-> ((load_here | start_here) & (decoding_q | read_select)) == '0);

  // The output unit reads only the oldest item, and only once it is done
  a_read_oldest :
  assert property (read_select != '0 |-> oldest_done && (read_select == oldest_select));

  // The other fields of the item and the last beat are checked by the unit checkers
  logic unused_fields;
  assign unused_fields = ^{user, oldest_meta};

endmodule

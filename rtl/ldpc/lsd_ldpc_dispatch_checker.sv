// Assertions for the slot rotation of the LDPC decoder, bound beside it
module lsd_ldpc_dispatch_checker
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned NUM_SLOTS = SLOTS_PER_CORE * NUM_CORES,
    localparam int unsigned SLOT_W    = 3
) (
    input logic clk,
    // The checks share rst_n with the unit's asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Ports
    input logic                           dispatch_input_free,
    input logic           [   SLOT_W-1:0] dispatch_input_slot,
    input logic                           input_dispatch_claim,
    input item_meta_t                     input_dispatch_meta,
    input logic           [NUM_CORES-1:0] core_dispatch_done_valid,
    input logic           [NUM_CORES-1:0] core_dispatch_done_slot,
    input logic                           dispatch_output_valid,
    input logic           [   SLOT_W-1:0] dispatch_output_slot,
    input item_meta_t                     dispatch_output_meta,
    input decode_status_t                 dispatch_output_status,
    input logic                           output_dispatch_release,
    input logic                           output_dispatch_sending,
    input logic                           dispatch_regs_busy,
    input logic                           regs_flush,

    // State
    input logic       [NUM_SLOTS-1:0][1:0] state,
    input item_meta_t [NUM_SLOTS-1:0]      meta,
    input logic       [   SLOT_W-1:0]      fill,
    input logic       [   SLOT_W-1:0]      output_pointer
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_CLAIMED = 2'd1;
  localparam logic [1:0] SLOT_DONE = 2'd2;
  localparam logic [1:0] SLOT_SENDING = 2'd3;
  localparam int unsigned OCCUPIED_W = SLOT_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(NUM_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Slots in rotation order from the output pointer
  logic [NUM_SLOTS-1:0] occupied;
  logic [OCCUPIED_W-1:0] occupied_count;
  logic [NUM_SLOTS-1:0] expected_occupied;
  logic [SLOT_W-1:0] fill_expected;

  always_comb begin
    int unsigned slot;
    occupied_count = '0;
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      occupied[index] = state[index] != SLOT_FREE;
      occupied_count  = occupied_count + OCCUPIED_W'(occupied[index]);
    end

    expected_occupied = '0;
    fill_expected = output_pointer;
    slot = int'(output_pointer);
    for (int unsigned distance = 0; distance < NUM_SLOTS; distance++) begin
      if (OCCUPIED_W'(distance) < occupied_count) begin
        expected_occupied[slot] = 1'b1;
        fill_expected = next_slot(SLOT_W'(slot));
      end
      slot = (slot == NUM_SLOTS - 1) ? 0 : slot + 1;
    end
  end

  // Previous cycle, kept in registers because the simulator mixes up the antecedents of |=>
  // properties across generate blocks
  logic flush_past_q;
  logic sending_past_q;
  logic release_past_q;
  logic claim_past_q;
  logic marker_past_q;
  logic [SLOT_W-1:0] fill_past_q;
  logic [SLOT_W-1:0] output_past_q;
  item_meta_t [NUM_SLOTS-1:0] meta_past_q;
  logic [NUM_SLOTS-1:0][1:0] state_past_q;

  always_ff @(posedge clk) begin
    flush_past_q <= regs_flush;
    sending_past_q <= output_dispatch_sending;
    release_past_q <= output_dispatch_release;
    claim_past_q <= input_dispatch_claim && !regs_flush;
    marker_past_q <= input_dispatch_meta.marker;
    fill_past_q <= fill;
    output_past_q <= output_pointer;
    meta_past_q <= meta;
    state_past_q <= state;
  end

  // Handshakes with the input and output units
  a_claim_when_free :
  assert property (input_dispatch_claim |-> dispatch_input_free);

  a_fill_slot :
  assert property (dispatch_input_slot == fill);

  a_output_slot :
  assert property (dispatch_output_slot == output_pointer);

  a_sending_when_valid :
  assert property (output_dispatch_sending |-> dispatch_output_valid);

  a_release_when_sending :
  assert property (output_dispatch_release |-> output_dispatch_sending);

  a_marker_status :
  assert property (dispatch_output_valid && dispatch_output_meta.marker |->
                   dispatch_output_status == '0);

  // Occupied slots run from the output pointer up to the fill pointer
  a_pointers_in_range :
  assert property ((OCCUPIED_W'(fill) < OCCUPIED_W'(NUM_SLOTS)) &&
                   (OCCUPIED_W'(output_pointer) < OCCUPIED_W'(NUM_SLOTS)));

  a_occupied_contiguous :
  assert property (occupied == expected_occupied);

  a_fill_after_occupied :
  assert property (fill == fill_expected);

  a_busy :
  assert property (dispatch_regs_busy == (occupied != '0));

  // Pointers move by one slot, the fill pointer on a claim and the output pointer on a release
  a_fill_moves_on_claim :
  assert property (!flush_past_q |-> fill == (claim_past_q ? next_slot(fill_past_q) : fill_past_q));

  a_output_moves_on_release :
  assert property (output_pointer == (release_past_q ? next_slot(output_past_q) : output_past_q));

  a_marker_done :
  assert property (claim_past_q && marker_past_q |-> state[fill_past_q] == SLOT_DONE);

  a_codeword_claimed :
  assert property (claim_past_q && !marker_past_q |-> state[fill_past_q] == SLOT_CLAIMED);

  // FLUSH keeps at most the slot whose item is being sent
  a_flush_frees :
  assert property (flush_past_q |->
                   (occupied_count == OCCUPIED_W'(sending_past_q && !release_past_q)) &&
                   (fill == (sending_past_q ? next_slot(
      output_past_q
  ) : output_past_q)));

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam int unsigned CORE = slot % NUM_CORES;
    localparam logic LOCAL_SLOT = 1'(slot / NUM_CORES);
    logic done_here;

    assign done_here = core_dispatch_done_valid[CORE] &&
        (core_dispatch_done_slot[CORE] == LOCAL_SLOT);

    a_done_when_claimed :
    assert property (done_here |-> state[slot] == SLOT_CLAIMED);

    a_sending_at_output :
    assert property (state[slot] == SLOT_SENDING |-> output_pointer == SLOT_W'(slot));

    a_meta_kept :
    assert property (state_past_q[slot] != SLOT_FREE |-> meta[slot] == meta_past_q[slot]);
  end

  // Items in claim order, each numbered at its claim. A flush keeps only the item being sent,
  // and numbering goes on behind it.
  localparam int unsigned NUMBER_W = 8;

  logic claim_now;
  logic survivor;
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] done_q;
  logic [NUM_SLOTS-1:0][NUMBER_W-1:0] number_q;
  item_meta_t [NUM_SLOTS-1:0] claimed_meta_q;
  logic [NUMBER_W-1:0] issue_q;
  logic [NUMBER_W-1:0] oldest_q;
  logic [NUM_SLOTS-1:0] fill_select;
  logic [NUM_SLOTS-1:0] oldest_select;
  logic [NUM_SLOTS-1:0] done_now;
  logic oldest_found;
  logic oldest_done;
  logic [SLOT_W-1:0] oldest_slot;
  item_meta_t oldest_meta;

  assign claim_now = input_dispatch_claim && !regs_flush;
  assign survivor  = output_dispatch_sending && !output_dispatch_release;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_record
    assign fill_select[slot] = dispatch_input_slot == SLOT_W'(slot);
    assign oldest_select[slot] = held_q[slot] && (number_q[slot] == oldest_q);
    assign done_now[slot] = core_dispatch_done_valid[slot%NUM_CORES] &&
        (core_dispatch_done_slot[slot%NUM_CORES] == 1'(slot / NUM_CORES));
  end

  always_comb begin
    oldest_slot = '0;
    oldest_meta = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (oldest_select[slot]) begin
        oldest_slot = SLOT_W'(slot);
        oldest_meta = claimed_meta_q[slot];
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
        end else if (output_dispatch_release && oldest_select[slot]) begin
          held_q[slot] <= 1'b0;
        end
        if (done_now[slot]) done_q[slot] <= 1'b1;
      end
      if (claim_now) issue_q <= issue_q + 1'b1;
      if (output_dispatch_release && oldest_found) oldest_q <= oldest_q + 1'b1;
    end
  end

  // Order: the output unit releases the oldest item, so none is lost, repeated or passed
  a_release_oldest :
  assert property (output_dispatch_release |-> oldest_found &&
                   (dispatch_output_slot == oldest_slot) && (dispatch_output_meta == oldest_meta));

  // A slot is offered to the input unit only when it holds no item
  a_free_empty :
  assert property (dispatch_input_free |-> (fill_select != '0) && ((fill_select & held_q) == '0));

  // The oldest item, once done, is offered to the output unit
  a_offer_oldest :
  assert property (oldest_done |-> dispatch_output_valid &&
                   (dispatch_output_slot == oldest_slot) && (dispatch_output_meta == oldest_meta));

endmodule

// Slot rotation of the LDPC decoder
//
// Items take the slots in a fixed rotation through a fill pointer, and the output unit takes
// them back in the same rotation through an output pointer, so items leave in the order they
// arrived. Each slot keeps its state, item data and decode status. A marker is done as soon as it
// claims its slot, a codeword when its core reports done, and the slot is freed when the output
// unit releases it after the last beat.
module lsd_ldpc_dispatch
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned NUM_SLOTS = SLOTS_PER_CORE * NUM_CORES,
    localparam int unsigned SLOT_W    = 3
) (
    input logic clk,
    input logic rst_n,

    // Fill side
    output logic                    dispatch_input_free,
    output logic       [SLOT_W-1:0] dispatch_input_slot,
    input  logic                    input_dispatch_claim,
    input  item_meta_t              input_dispatch_meta,

    // Core done reports, local slot numbers
    input logic           [NUM_CORES-1:0] core_dispatch_done_valid,
    input logic           [NUM_CORES-1:0] core_dispatch_done_slot,
    input decode_status_t [NUM_CORES-1:0] core_dispatch_done_status,

    // Output side
    output logic                        dispatch_output_valid,
    output logic           [SLOT_W-1:0] dispatch_output_slot,
    output item_meta_t                  dispatch_output_meta,
    output decode_status_t              dispatch_output_status,
    input  logic                        output_dispatch_release,
    input  logic                        output_dispatch_sending,

    output logic dispatch_regs_busy,
    input  logic regs_flush
);

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_CLAIMED = 2'd1,
    SLOT_DONE    = 2'd2,
    SLOT_SENDING = 2'd3
  } slot_state_e;

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // State
  slot_state_e [NUM_SLOTS-1:0] state_q;
  item_meta_t [NUM_SLOTS-1:0] meta_q;
  decode_status_t [NUM_SLOTS-1:0] status_q;
  logic [SLOT_W-1:0] fill_q;
  logic [SLOT_W-1:0] output_q;

  // Requests of this cycle
  logic claim;
  logic release_slot;
  logic keep_sending;

  assign claim = input_dispatch_claim && !regs_flush;
  assign release_slot = output_dispatch_release;
  assign keep_sending = output_dispatch_sending && !output_dispatch_release;

  // Pointers
  logic [SLOT_W-1:0] fill_d;
  logic [SLOT_W-1:0] output_d;
  logic pointer_enable;

  always_comb begin
    fill_d   = fill_q;
    output_d = output_q;
    if (regs_flush) begin
      fill_d   = output_dispatch_sending ? next_slot(output_q) : output_q;
      output_d = release_slot ? next_slot(output_q) : output_q;
    end else begin
      if (claim) begin
        fill_d = next_slot(fill_q);
      end
      if (release_slot) begin
        output_d = next_slot(output_q);
      end
    end
  end

  assign pointer_enable = regs_flush || claim || release_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q   <= '0;
      output_q <= '0;
    end else if (pointer_enable) begin
      fill_q   <= fill_d;
      output_q <= output_d;
    end
  end

  // Slots
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam int unsigned CORE = slot % NUM_CORES;
    localparam logic LOCAL_SLOT = 1'(slot / NUM_CORES);
    localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(slot);

    logic fill_here;
    logic output_here;
    logic done_here;
    logic claim_here;
    slot_state_e state_d;
    logic state_enable;
    logic status_enable;
    decode_status_t status_d;

    assign fill_here = fill_q == SLOT;
    assign output_here = output_q == SLOT;
    assign claim_here = claim && fill_here;
    assign done_here = core_dispatch_done_valid[CORE] &&
        (core_dispatch_done_slot[CORE] == LOCAL_SLOT);

    // Flush frees every slot but the one whose item is on the output
    always_comb begin
      state_d = state_q[slot];
      if (regs_flush) begin
        state_d = (output_here && keep_sending) ? SLOT_SENDING : SLOT_FREE;
      end else if (release_slot && output_here) begin
        state_d = SLOT_FREE;
      end else if (claim_here) begin
        state_d = input_dispatch_meta.marker ? SLOT_DONE : SLOT_CLAIMED;
      end else if (done_here) begin
        state_d = SLOT_DONE;
      end else if (output_here && output_dispatch_sending && (state_q[slot] == SLOT_DONE)) begin
        state_d = SLOT_SENDING;
      end
    end

    assign state_enable = state_d != state_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot] <= SLOT_FREE;
      end else if (state_enable) begin
        state_q[slot] <= state_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q[slot] <= '0;
      end else if (claim_here) begin
        meta_q[slot] <= input_dispatch_meta;
      end
    end

    // A marker has a zero status
    assign status_enable = claim_here || (done_here && !regs_flush);
    assign status_d = claim_here ? '0 : core_dispatch_done_status[CORE];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_q[slot] <= '0;
      end else if (status_enable) begin
        status_q[slot] <= status_d;
      end
    end
  end

  // Outputs, one compare per slot so no read passes the end of the arrays
  slot_state_e fill_state;
  slot_state_e output_state;
  item_meta_t output_meta;
  decode_status_t output_status;
  logic busy;

  always_comb begin
    fill_state = SLOT_FREE;
    output_state = SLOT_FREE;
    output_meta = '0;
    output_status = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (fill_q == SLOT_W'(slot)) begin
        fill_state = state_q[slot];
      end
      if (output_q == SLOT_W'(slot)) begin
        output_state  = state_q[slot];
        output_meta   = meta_q[slot];
        output_status = status_q[slot];
      end
    end
  end

  assign dispatch_input_free = fill_state == SLOT_FREE;
  assign dispatch_input_slot = fill_q;

  assign dispatch_output_valid = (output_state == SLOT_DONE) || (output_state == SLOT_SENDING);
  assign dispatch_output_slot = output_q;
  assign dispatch_output_meta = output_meta;
  assign dispatch_output_status = output_status;

  always_comb begin
    busy = 1'b0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      busy = busy || (state_q[slot] != SLOT_FREE);
    end
  end

  assign dispatch_regs_busy = busy;

endmodule

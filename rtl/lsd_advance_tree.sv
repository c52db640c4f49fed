// Distribution tree of the advance enable.
// The output buffer's lead register drives one register per unit, and each of those drives the
// unit's leaves, one per group of registers. Every leaf is therefore the lead delayed by exactly
// ADVANCE_LEAD cycles, and all leaves change in the same cycle. The keep attribute stops
// synthesis from joining the copies back into one register, which would undo the tree.
module lsd_advance_tree
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic advance_lead,

    output logic [NUM_CORES-1:0][CORE_LEAVES-1:0] core_advance,
    output logic [DISPATCH_LEAVES-1:0] dispatch_advance,
    output logic [STORE_LEAVES-1:0] store_advance,
    output logic [ROTATE_LEAVES-1:0] rotate_advance,
    output logic [BACKEND_LEAVES-1:0] backend_advance,
    output logic [OUTBUF_LEAVES-1:0] outbuf_advance
);

  // Level 1, one copy per unit
  logic [NUM_CORES-1:0] core_unit_q;
  logic dispatch_unit_q;
  logic store_unit_q;
  logic rotate_unit_q;
  logic backend_unit_q;
  logic outbuf_unit_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_unit_q <= '1;
      dispatch_unit_q <= 1'b1;
      store_unit_q <= 1'b1;
      rotate_unit_q <= 1'b1;
      backend_unit_q <= 1'b1;
      outbuf_unit_q <= 1'b1;
    end else begin
      core_unit_q <= {NUM_CORES{advance_lead}};
      dispatch_unit_q <= advance_lead;
      store_unit_q <= advance_lead;
      rotate_unit_q <= advance_lead;
      backend_unit_q <= advance_lead;
      outbuf_unit_q <= advance_lead;
    end
  end

  // Level 2, the leaves
  logic [NUM_CORES-1:0][CORE_LEAVES-1:0] core_leaf_q;
  logic [DISPATCH_LEAVES-1:0] dispatch_leaf_q;
  logic [STORE_LEAVES-1:0] store_leaf_q;
  logic [ROTATE_LEAVES-1:0] rotate_leaf_q;
  logic [BACKEND_LEAVES-1:0] backend_leaf_q;
  logic [OUTBUF_LEAVES-1:0] outbuf_leaf_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_leaf_q <= '1;
      dispatch_leaf_q <= '1;
      store_leaf_q <= '1;
      rotate_leaf_q <= '1;
      backend_leaf_q <= '1;
      outbuf_leaf_q <= '1;
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        core_leaf_q[core] <= {CORE_LEAVES{core_unit_q[core]}};
      end
      dispatch_leaf_q <= {DISPATCH_LEAVES{dispatch_unit_q}};
      store_leaf_q <= {STORE_LEAVES{store_unit_q}};
      rotate_leaf_q <= {ROTATE_LEAVES{rotate_unit_q}};
      backend_leaf_q <= {BACKEND_LEAVES{backend_unit_q}};
      outbuf_leaf_q <= {OUTBUF_LEAVES{outbuf_unit_q}};
    end
  end

  assign core_advance = core_leaf_q;
  assign dispatch_advance = dispatch_leaf_q;
  assign store_advance = store_leaf_q;
  assign rotate_advance = rotate_leaf_q;
  assign backend_advance = backend_leaf_q;
  assign outbuf_advance = outbuf_leaf_q;

endmodule

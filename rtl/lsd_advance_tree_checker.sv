// Assertions of the advance distribution tree
module lsd_advance_tree_checker
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_LEAVES = 2
) (
    input logic clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic advance_lead,
    input logic [NUM_LEAVES-1:0] leaves
);

  // Every copy asserted low and high again in the same cycle
  leaves_equal_a :
  assert property (@(posedge clk) disable iff (!rst_n) (leaves == '0) || (leaves == '1));

  // Each leaf is the lead delayed by exactly ADVANCE_LEAD cycles
  leaves_delay_a :
  assert property (@(posedge clk) disable iff (!rst_n) leaves == {NUM_LEAVES{$past(
      advance_lead, ADVANCE_LEAD
  )}});

endmodule

`ifndef SYNTHESIS
bind lsd_advance_tree lsd_advance_tree_checker #(
    .NUM_LEAVES(NUM_CORES * CORE_LEAVES + DISPATCH_LEAVES + STORE_LEAVES + ROTATE_LEAVES +
                BACKEND_LEAVES + OUTBUF_LEAVES)
) tree_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance_lead(advance_lead),
    .leaves({
      core_advance, dispatch_advance, store_advance, rotate_advance, backend_advance, outbuf_advance
    })
);
`endif

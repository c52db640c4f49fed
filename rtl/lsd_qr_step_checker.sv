// Assertions of one QR column step
module lsd_qr_step_checker
  import lsd_qr_pkg::*;
(
    input logic       clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [2:0] lane_claims,
    input logic [2:0] misc_claims
);

  // The schedule never gives a multiplier two operations in one cycle
  lane_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) lane_claims <= 3'd1);

  misc_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) misc_claims <= 3'd1);

endmodule

`ifndef SYNTHESIS
bind lsd_qr_step lsd_qr_step_checker step_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_claims(lane_claims),
    .misc_claims(misc_claims)
);
`endif

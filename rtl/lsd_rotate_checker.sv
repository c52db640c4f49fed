// Assertions of the rotation unit
module lsd_rotate_checker
  import lsd_pkg::*;
(
    input logic                               clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                               advance,
    input logic                               flush,
    input logic                               rot_in_valid,
    input logic     [           2:0]          rot_in_nt,
    input logic     [           2:0]          rot_in_nr,
    input logic                               busy_q,
    input logic                               prod_valid_q,
    input logic                               out_valid_q,
    input lsd_ctx_t                           out_ctx_q,
    input logic     [MAX_LEVELS-1:0][Z_W-1:0] z_work_q
);

  // One vector at a time, Nt cycles each
  no_overlap_a :
  assert property (@(posedge clk) disable iff (!rst_n) rot_in_valid |-> !busy_q);

  legal_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_in_valid |-> (rot_in_nt >= 3'd1 && rot_in_nt <= 3'(MAX_NT) && rot_in_nr >= rot_in_nt &&
                        rot_in_nr <= 3'(MAX_NR)));

  // Frozen while advance is low
  frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) (!advance && !flush) |=> $stable(
      {busy_q, prod_valid_q, out_valid_q, out_ctx_q, z_work_q}
  ));

endmodule

`ifndef SYNTHESIS
bind lsd_rotate lsd_rotate_checker rotate_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .flush       (flush),
    .rot_in_valid(rot_in_valid),
    .rot_in_nt   (rot_in_nt),
    .rot_in_nr   (rot_in_nr),
    .busy_q      (busy_q),
    .prod_valid_q(prod_valid_q),
    .out_valid_q (out_valid_q),
    .out_ctx_q   (out_ctx_q),
    .z_work_q    (z_work_q)
);
`endif

// Assertions of the single-port RAM wrapper
module lsd_ram_sp_checker #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned ADDR_W = 10
) (
    input logic              clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic              rd_en,
    input logic              wr_en,
    input logic [ADDR_W-1:0] addr
);

  logic addr_in_range;

  assign addr_in_range = 32'(addr) < DEPTH;

  read_write_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_en));

  addr_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_en || wr_en) |-> addr_in_range);

endmodule

`ifndef SYNTHESIS
bind lsd_ram_sp lsd_ram_sp_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) ram_sp_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .rd_en(rd_en),
    .wr_en(wr_en),
    .addr (addr)
);
`endif

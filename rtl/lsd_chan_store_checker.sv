// Assertions of the channel store
module lsd_chan_store_checker
  import lsd_pkg::*;
#(
    parameter int unsigned STORE_DEPTH = 1024
) (
    input logic                        clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                        advance,
    input logic                        flush,
    input logic            [      1:0] ram_rd_en,
    input logic            [      1:0] ram_wr_en,
    input logic                        store_rd_valid,
    input logic            [SUB_W-1:0] store_rd_subcarrier,
    input logic                        qr_wr_valid,
    input logic            [SUB_W-1:0] qr_wr_subcarrier,
    input logic                        read_valid_s1_q,
    input logic                        store_valid,
    input lsd_chan_entry_t             store_entry,
    input logic                        store_loaded
);

  logic rd_subcarrier_fits;
  logic wr_subcarrier_fits;

  assign rd_subcarrier_fits = 32'(store_rd_subcarrier) < STORE_DEPTH;
  assign wr_subcarrier_fits = 32'(qr_wr_subcarrier) < STORE_DEPTH;

  // A bank is never read and written in one cycle
  bank0_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_rd_en[0] && ram_wr_en[0]));
  bank1_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_rd_en[1] && ram_wr_en[1]));

  // Upper subcarrier bits are zero with a reduced depth
  read_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) store_rd_valid |-> rd_subcarrier_fits);
  write_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) qr_wr_valid |-> wr_subcarrier_fits);

  // Read path frozen while advance is low
  read_stage_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) (!advance && !flush) |=> $stable(
      read_valid_s1_q
  ));
  output_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) (!advance && !flush) |=> $stable(
      {store_valid, store_entry, store_loaded}
  ));

endmodule

`ifndef SYNTHESIS
bind lsd_chan_store lsd_chan_store_checker #(
    .STORE_DEPTH(STORE_DEPTH)
) chan_store_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .advance            (advance),
    .flush              (flush),
    .ram_rd_en          (ram_rd_en),
    .ram_wr_en          (ram_wr_en),
    .store_rd_valid     (store_rd_valid),
    .store_rd_subcarrier(store_rd_subcarrier),
    .qr_wr_valid        (qr_wr_valid),
    .qr_wr_subcarrier   (qr_wr.subcarrier),
    .read_valid_s1_q    (read_valid_s1_q),
    .store_valid        (store_valid),
    .store_entry        (store_entry),
    .store_loaded       (store_loaded)
);
`endif

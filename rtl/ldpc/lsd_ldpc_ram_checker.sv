// Assertions of the one-read one-write RAM wrapper
module lsd_ldpc_ram_checker #(
    parameter int unsigned DEPTH     = 32,
    parameter int unsigned WIDTH     = 46,
    parameter int unsigned ADDR_W    = 5,
    parameter bit          READ_HOLD = 1'b1
) (
    input logic              clk,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
    // Checked only with the hold
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ WIDTH-1:0] read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address
);

  // The wrapper has no reset, and its users hold both enables low while they are in reset

  read_address_in_range_a :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

  write_address_in_range_a :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);

  // The macros leave a read of the word written in the same cycle undefined
  read_write_apart_a :
  assert property (@(posedge clk) (read_enable && write_enable) |-> read_address != write_address);

  // Held data. The wrapper has no reset, so the checker's own flag starts low at time zero.
  if (READ_HOLD) begin : g_hold
    bit read_seen;

    initial read_seen = 1'b0;

    always @(posedge clk) begin
      if (read_enable) read_seen <= 1'b1;
    end

    read_data_held_a :
    assert property (@(posedge clk) (read_seen && !read_enable) |=> $stable(read_data));
  end

endmodule

`ifndef SYNTHESIS
bind lsd_ldpc_ram lsd_ldpc_ram_checker #(
    .DEPTH    (DEPTH),
    .WIDTH    (WIDTH),
    .ADDR_W   (ADDR_W),
    .READ_HOLD(READ_HOLD)
) ram_checker (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data),
    .write_enable (write_enable),
    .write_address(write_address)
);
`endif

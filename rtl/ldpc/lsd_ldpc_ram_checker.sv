// Assertions of the one-read one-write RAM wrapper
module lsd_ldpc_ram_checker #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned ADDR_W = 5
) (
    input logic              clk,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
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

endmodule

`ifndef SYNTHESIS
bind lsd_ldpc_ram lsd_ldpc_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) ram_checker (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_address (read_address),
    .write_enable (write_enable),
    .write_address(write_address)
);
`endif

// Q FIFO of the core
//
// The read path pushes the Q row of every circulant in stage 4, and the write path pops the rows in
// the same order in stage 1, with the data in stage 2. The sequencer's schedule bounds the fill,
// so the FIFO has no full or empty flag, and the checker watches the level instead.
module lsd_ldpc_q_fifo
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic     push_valid,
    input app_row_t push_row,

    input  logic     pop_valid,
    output app_row_t pop_row,

    output logic [LEVEL_W-1:0] level
);

  logic [LEVEL_W-1:0] write_pointer_q;
  logic [LEVEL_W-1:0] read_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (flush) begin
      write_pointer_q <= '0;
    end else if (push_valid) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (flush) begin
      read_pointer_q <= '0;
    end else if (pop_valid) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  assign level = write_pointer_q - read_pointer_q;

  lsd_ldpc_ram #(
      .DEPTH    (DEPTH),
      .WIDTH    ($bits(app_row_t)),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk          (clk),
      .read_enable  (pop_valid),
      .read_address (read_pointer_q[ADDR_W-1:0]),
      .read_data    (pop_row),
      .write_enable (push_valid),
      .write_address(write_pointer_q[ADDR_W-1:0]),
      .write_data   (push_row)
  );

endmodule

// Simulation model of the platform's 1R1W register-file macros, one instance per macro size
module lsd_ldpc_regfile_model #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned BITS   = 46,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];
  logic [BITS-1:0] read_q;
  logic read_done_q;
  logic collision_q;

  // A set mask bit writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      read_q <= mem_q[raddr_in];
    end
    read_done_q <= ren_in;
    collision_q <= ren_in && wen_in && (raddr_in == waddr_in);
  end

  // The output is defined only in the cycle after a read, and a read of the word written in the
  // same cycle is undefined. We invert the word in both cases, so that a reader relying on either
  // fails in simulation.
  assign rdata_out = (read_done_q && !collision_q) ? read_q : ~read_q;

endmodule

// Simulation model of the 256 x 256 single-port RAM macro, with the platform's pin names
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[256];
  logic [255:0] rd_q;
  logic rd_done_q;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_q <= mem_q[addr_in];
    end
    rd_done_q <= ce_in && !we_in;
  end

  // Inverted outside the cycle after a read, like the wrapper's own model
  assign rd_out = rd_done_q ? rd_q : ~rd_q;

endmodule

// The two-bit token stream of lsd_qr_step_env against a shift register of accepted matrices, which
// is how the QR unit makes its tokens
module lsd_token_stream_check
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start
);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic [3:0] phase_q;
  logic accept;

  assign accept = start && (phase_q == '0) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 4'd1;
    end
  end

  // Shift register
  logic [STEP_TOKENS-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else if (flush) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STEP_TOKENS-2:0], accept};
    end
  end

  // Two-bit form
  logic young_q;
  logic old_q;
  logic [3:0] age;
  logic [STEP_TOKENS-1:0] tok;

  assign age = phase_q - 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      young_q <= 1'b0;
      old_q   <= 1'b0;
    end else if (flush) begin
      young_q <= 1'b0;
      old_q   <= 1'b0;
    end else if (phase_q == '0) begin
      young_q <= accept;
      old_q   <= young_q;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < STEP_TOKENS; t++) begin
      tok[t] = ((t == int'(age)) && young_q) || ((t == int'(age) + QR_STEP_CYCLES) && old_q);
    end
  end

  always_comb begin
    if (started) assert (tok == chain_q);
  end

endmodule

// A column step in the token stream of the QR unit, for the mutant equivalence proofs
module lsd_qr_step_env
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
#(
    parameter int unsigned K = 0,
    localparam int unsigned SLOTS = MAX_NT - K,
    localparam int unsigned OUT_SLOTS = (K + 1 < MAX_NT) ? MAX_NT - 1 - K : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               flush,
    input  logic                               start,
    input  lsd_qr_col_t    [        SLOTS-1:0] in_cols,
    input  lsd_qr_bundle_t                     in_bundle,
    input  logic           [      RSQRT_W-1:0] rsqrt_w,
    input  logic           [RSQRT_SHIFT_W-1:0] rsqrt_shift,
    output logic                               rsqrt_req_valid,
    output logic           [       NORM_W-1:0] rsqrt_req_norm,
    output lsd_qr_col_t    [    OUT_SLOTS-1:0] out_cols,
    output lsd_qr_bundle_t                     out_bundle
);

  // Reset held in the first cycle, so both copies leave the same reset
  logic started_q = 1'b0;
  logic step_rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign step_rst_n = rst_n && started_q;

  // Tokens as the QR unit makes them. A matrix starts only in the first cycle of a 16-cycle frame,
  // and a flush drops every matrix in flight. Token t is a matrix that started t + 1 cycles ago,
  // so the frame phase leaves at most two matrices in the step, one started at the last phase 0
  // (young) and one 16 cycles before it (old). Keeping just these two bits makes every state of
  // the stream one the QR unit can reach, which keeps the induction short. The unit also delays
  // the tokens by the step's start offset, which changes nothing the step can see.
  logic [3:0] phase_q;
  logic [3:0] age;
  logic young_q;
  logic old_q;
  logic accept;
  logic [STEP_TOKENS-1:0] tok;

  assign accept = start && (phase_q == '0) && !flush;
  assign age = phase_q - 4'd1;

  always_ff @(posedge clk or negedge step_rst_n) begin
    if (!step_rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 4'd1;
    end
  end

  always_ff @(posedge clk or negedge step_rst_n) begin
    if (!step_rst_n) begin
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

  if (STEP_TOKENS > 2 * QR_STEP_CYCLES) begin : g_span_check
    $error("a step holds more than two matrices, which the token stream does not model");
  end

  always_comb begin
    for (int unsigned t = 0; t < STEP_TOKENS; t++) begin
      tok[t] = ((t == int'(age)) && young_q) || ((t == int'(age) + QR_STEP_CYCLES) && old_q);
    end
  end

  lsd_qr_step #(
      .K(K)
  ) u_step (
      .clk            (clk),
      .rst_n          (step_rst_n),
      .tok            (tok),
      .in_cols        (in_cols),
      .in_bundle      (in_bundle),
      .rsqrt_req_valid(rsqrt_req_valid),
      .rsqrt_req_norm (rsqrt_req_norm),
      .rsqrt_w        (rsqrt_w),
      .rsqrt_shift    (rsqrt_shift),
      .out_cols       (out_cols),
      .out_bundle     (out_bundle)
  );

endmodule

// MMSE sorted QR unit. A matrix is taken only in the first cycle of each 16-cycle frame and then
// follows a fixed schedule through the start stage and four column steps, driven by a chain of
// valid tokens, so the store write leaves exactly QR_LATENCY cycles after acceptance. The stages
// share one rsqrt, and each owns the cycle of the frame in which it sends its request.
// An end-of-job marker takes a frame of its own and leaves one cycle after the write slot of the
// frame before it, which is after every earlier write and before every later one.
module lsd_qr
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          flush,
    input  logic          qr_in_valid,
    output logic          qr_in_ready,
    input  lsd_qr_in_t    qr_in,
    output logic          qr_wr_valid,
    output lsd_store_wr_t qr_wr,
    output logic          qr_done_valid,
    output logic          qr_done_bank
);

  localparam int unsigned REQUESTERS = QR_STEPS + 1;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned TOKENS = step_start(QR_STEPS - 1) + STEP_TOKENS;

  // Frame phase and acceptance
  logic [3:0] phase_q;
  logic       qr_accept;
  logic       matrix_accept;
  logic       marker_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 4'd1;
    end
  end

  assign qr_in_ready   = (phase_q == '0) && !flush;
  assign qr_accept     = qr_in_valid && qr_in_ready;
  assign matrix_accept = qr_accept && !qr_in.marker;
  assign marker_accept = qr_accept && qr_in.marker;

  // Matrix tokens, tok[t] is a matrix accepted t cycles ago
  logic [TOKENS-1:0] tok;
  logic [TOKENS-1:1] tok_q;

  assign tok = {tok_q, matrix_accept};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_q <= '0;
    end else if (flush) begin
      tok_q <= '0;
    end else begin
      tok_q <= tok[TOKENS-2:0];
    end
  end

  // Marker tokens
  logic [MARKER_LATENCY-1:1] marker_q;
  logic [MARKER_LATENCY-1:1] marker_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q      <= '0;
      marker_bank_q <= '0;
    end else if (flush) begin
      marker_q      <= '0;
      marker_bank_q <= '0;
    end else begin
      marker_q      <= {marker_q[MARKER_LATENCY-2:1], marker_accept};
      marker_bank_q <= {marker_bank_q[MARKER_LATENCY-2:1], qr_in.bank};
    end
  end

  // rsqrt requests, one fixed cycle of the frame per requester
  logic [   REQUESTERS-1:0]             req_valid;
  logic [   REQUESTERS-1:0][NORM_W-1:0] req_norm;
  logic                                 rsqrt_req_valid;
  logic [        TAG_W-1:0]             rsqrt_req_tag;
  logic [       NORM_W-1:0]             rsqrt_req_norm;
  logic                                 rsqrt_rsp_valid;
  logic [        TAG_W-1:0]             rsqrt_rsp_tag;
  logic [      RSQRT_W-1:0]             rsqrt_rsp_w;
  logic [RSQRT_SHIFT_W-1:0]             rsqrt_rsp_shift;

  function automatic logic [3:0] request_slot(input int unsigned requester);
    if (requester == 0) return '0;
    return 4'(step_start(requester - 1) % QR_STEP_CYCLES);
  endfunction

  assign req_valid[0] = matrix_accept;

  always_comb begin
    rsqrt_req_valid = 1'b0;
    rsqrt_req_tag   = '0;
    rsqrt_req_norm  = '0;
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      if (phase_q == request_slot(requester)) begin
        rsqrt_req_valid = req_valid[requester];
        rsqrt_req_tag   = TAG_W'(requester);
        rsqrt_req_norm  = req_norm[requester];
      end
    end
  end

  lsd_rsqrt #(
      .TAG_W(TAG_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(rsqrt_req_valid),
      .req_tag  (rsqrt_req_tag),
      .req_norm (rsqrt_req_norm),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp_tag  (rsqrt_rsp_tag),
      .rsp_w    (rsqrt_rsp_w),
      .rsp_shift(rsqrt_rsp_shift)
  );

  // Start stage
  lsd_qr_col_t    [MAX_NT-1:0] start_cols;
  lsd_qr_bundle_t              start_bundle;

  lsd_qr_start u_start (
      .clk         (clk),
      .tok         (tok[START_SPAN-1:0]),
      .qr_in       (qr_in),
      .rsqrt_norm  (req_norm[0]),
      .rsqrt_w     (rsqrt_rsp_w),
      .rsqrt_shift (rsqrt_rsp_shift),
      .start_cols  (start_cols),
      .start_bundle(start_bundle)
  );

  // Column steps
  for (genvar k = 0; k < QR_STEPS; k++) begin : g_step
    localparam int unsigned START = step_start(k);
    localparam int unsigned SLOTS = MAX_NT - k;
    localparam int unsigned OUT_SLOTS = (k + 1 < MAX_NT) ? MAX_NT - 1 - k : 1;

    lsd_qr_col_t    [    SLOTS-1:0] in_cols;
    lsd_qr_bundle_t                 in_bundle;
    // The last step has no remaining columns to hand on
    /* verilator lint_off UNUSEDSIGNAL */
    lsd_qr_col_t    [OUT_SLOTS-1:0] out_cols;
    /* verilator lint_on UNUSEDSIGNAL */
    lsd_qr_bundle_t                 out_bundle;

    if (k == 0) begin : g_first
      assign in_cols   = start_cols;
      assign in_bundle = start_bundle;
    end else begin : g_later
      assign in_cols   = g_step[k-1].out_cols;
      assign in_bundle = g_step[k-1].out_bundle;
    end

    lsd_qr_step #(
        .K(k)
    ) u_step (
        .clk            (clk),
        .rst_n          (rst_n),
        .tok            (tok[START+STEP_TOKENS-1:START]),
        .in_cols        (in_cols),
        .in_bundle      (in_bundle),
        .rsqrt_req_valid(req_valid[k+1]),
        .rsqrt_req_norm (req_norm[k+1]),
        .rsqrt_w        (rsqrt_rsp_w),
        .rsqrt_shift    (rsqrt_rsp_shift),
        .out_cols       (out_cols),
        .out_bundle     (out_bundle)
    );
  end

  // Store write and marker
  // The store write takes the bank, subcarrier and entry of the header, not its configuration
  /* verilator lint_off UNUSEDSIGNAL */
  lsd_qr_bundle_t last_bundle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           wr_valid_q;
  logic           done_valid_q;
  logic           done_bank_q;

  assign last_bundle = g_step[QR_STEPS-1].out_bundle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      done_valid_q <= 1'b0;
      done_bank_q  <= 1'b0;
    end else begin
      wr_valid_q   <= tok[QR_LATENCY-1] && !flush;
      done_valid_q <= marker_q[MARKER_LATENCY-1] && !flush;
      done_bank_q  <= marker_bank_q[MARKER_LATENCY-1];
    end
  end

  assign qr_wr_valid      = wr_valid_q;
  assign qr_wr.bank       = last_bundle.bank;
  assign qr_wr.subcarrier = last_bundle.subcarrier;
  assign qr_wr.entry      = last_bundle.entry;
  assign qr_done_valid    = done_valid_q;
  assign qr_done_bank     = done_bank_q;

endmodule

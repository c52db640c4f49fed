// Assertions of the QR unit
module lsd_qr_checker
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
#(
    parameter int unsigned REQUESTERS = QR_STEPS + 1,
    parameter int unsigned TAG_W = 3,
    parameter int unsigned TOKENS = 2
) (
    input logic                        clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                        flush,
    input logic                        qr_in_valid,
    input logic                        qr_in_ready,
    input lsd_qr_in_t                  qr_in,
    input logic                        qr_wr_valid,
    input logic                        qr_wr_bank,
    input logic       [     SUB_W-1:0] qr_wr_subcarrier,
    input logic                        qr_done_valid,
    input logic                        qr_done_bank,
    input logic       [           3:0] phase_q,
    input logic       [    TOKENS-1:0] tok,
    input logic       [REQUESTERS-1:0] req_valid,
    input logic                        rsqrt_req_valid,
    input logic       [     TAG_W-1:0] rsqrt_req_tag,
    input logic                        rsqrt_rsp_valid,
    input logic       [     TAG_W-1:0] rsqrt_rsp_tag
);

  localparam int unsigned QUEUE = 8;
  localparam int unsigned LATENCY_LIMIT = 112;

  logic qr_accept;

  assign qr_accept = qr_in_valid && qr_in_ready;

  // Input handshake
  in_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qr_in_valid && !qr_in_ready && !flush) |=> flush || (qr_in_valid && $stable(
      qr_in
  )));

  in_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qr_accept && !qr_in.marker) |-> ((qr_in.nt >= 3'd1) && (qr_in.nt <= 3'(MAX_NT)) &&
                                        (qr_in.nr >= qr_in.nt) && (qr_in.nr <= 3'(MAX_NR))));

  ready_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !qr_in_ready);

  // One item per 16-cycle frame
  int unsigned since_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_ready <= QR_STEP_CYCLES;
    end else if (qr_in_ready) begin
      since_ready <= 1;
    end else if (since_ready < QR_STEP_CYCLES) begin
      since_ready <= since_ready + 1;
    end
  end

  ready_rate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_in_ready |-> since_ready >= QR_STEP_CYCLES);

  // Nothing leaves after a flush cycle
  no_write_flushed_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      flush
  ) |-> !qr_wr_valid && !qr_done_valid);

  // Order model: every accepted matrix is written once, in order, and every marker leaves after
  // the writes of the matrices ahead of it and before any later write
  typedef struct packed {
    logic             marker;
    logic             bank;
    logic [SUB_W-1:0] subcarrier;
    longint unsigned  accepted;
  } item_t;

  item_t           [QUEUE-1:0] queue;
  int unsigned                 head;
  int unsigned                 count;
  longint unsigned             cycle;
  item_t                       oldest;

  assign oldest = queue[head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= 0;
      count <= 0;
      cycle <= 0;
    end else begin
      int unsigned next_count;
      int unsigned next_head;
      cycle <= cycle + 1;
      next_count = count;
      next_head  = head;
      if (qr_wr_valid || qr_done_valid) begin
        next_head  = (head + 1) & (QUEUE - 1);
        next_count = next_count - 1;
      end
      if (qr_accept) begin
        queue[(head+count)&(QUEUE-1)] <= '{
            marker: qr_in.marker,
            bank: qr_in.bank,
            subcarrier: qr_in.subcarrier,
            accepted: cycle
        };
        next_count = next_count + 1;
      end
      if (flush) begin
        next_count = 0;
      end
      head  <= next_head;
      count <= next_count;
    end
  end

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) count < QUEUE);

  one_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(qr_wr_valid && qr_done_valid));

  write_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_wr_valid |-> (count > 0) && !oldest.marker && (qr_wr_bank == oldest.bank) &&
      (qr_wr_subcarrier == oldest.subcarrier));

  write_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_wr_valid |-> (cycle - oldest.accepted == 64'(QR_LATENCY)) &&
      (cycle - oldest.accepted <= 64'(LATENCY_LIMIT)));

  marker_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_done_valid |-> (count > 0) && oldest.marker && (qr_done_bank == oldest.bank));

  // Fixed rsqrt slots and the rsqrt pipeline valid bits
  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_slot
    localparam logic [3:0] SLOT = (requester == 0) ? 4'd0 : 4'(step_start(
        requester - 1
    ) % QR_STEP_CYCLES);
    localparam int unsigned ANSWER = (requester == 0) ? RSQRT_LATENCY : step_start(
        requester - 1
    ) + STEP_RSQRT;

    slot_a :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[requester] |-> phase_q == SLOT);

    answer_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tok[ANSWER] |-> rsqrt_rsp_valid && (rsqrt_rsp_tag == TAG_W'(requester)));
  end

  // Each step copies its inputs before the step ahead of it writes the next matrix over them
  for (genvar k = 0; k + 1 < QR_STEPS; k++) begin : g_window
    if (!step_window_ok(k)) begin : g_overlap
      $error("step %0d copies its inputs after step %0d overwrites them", k + 1, k);
    end
  end

  // Each step is done with its working set before it copies the next matrix
  for (genvar k = 0; k < QR_STEPS; k++) begin : g_hold
    if (!step_hold_ok(k)) begin : g_overlap
      $error("step %0d reads its working set after the next matrix is copied", k);
    end
  end

  rsqrt_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rsqrt_req_valid |-> ##RSQRT_LATENCY rsqrt_rsp_valid &&
      (rsqrt_rsp_tag == $past(
      rsqrt_req_tag, RSQRT_LATENCY
  )));

  rsqrt_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_rsp_valid |-> $past(
      rsqrt_req_valid, RSQRT_LATENCY
  ));

endmodule

`ifndef SYNTHESIS
bind lsd_qr lsd_qr_checker #(
    .REQUESTERS(REQUESTERS),
    .TAG_W     (TAG_W),
    .TOKENS    (TOKENS)
) qr_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .qr_in_valid     (qr_in_valid),
    .qr_in_ready     (qr_in_ready),
    .qr_in           (qr_in),
    .qr_wr_valid     (qr_wr_valid),
    .qr_wr_bank      (qr_wr.bank),
    .qr_wr_subcarrier(qr_wr.subcarrier),
    .qr_done_valid   (qr_done_valid),
    .qr_done_bank    (qr_done_bank),
    .phase_q         (phase_q),
    .tok             (tok),
    .req_valid       (req_valid),
    .rsqrt_req_valid (rsqrt_req_valid),
    .rsqrt_req_tag   (rsqrt_req_tag),
    .rsqrt_rsp_valid (rsqrt_rsp_valid),
    .rsqrt_rsp_tag   (rsqrt_rsp_tag)
);
`endif

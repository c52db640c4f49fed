// Assertions of the output buffer and the LLR stream
module lsd_outbuf_checker
  import lsd_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned FLIGHT_W = 8
) (
    input logic clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush,
    input logic advance_lead,
    input logic advance,
    input logic push,
    input logic pop,
    input logic [AXIS_OUT_W-1:0] beat_llr,
    input logic [LLR_USER_W-1:0] beat_user,
    input logic beat_last,
    input logic [COUNT_W-1:0] count_q,
    input logic vec_accept,
    input logic [FLIGHT_W-1:0] flight_q,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [AXIS_OUT_W-1:0] m_axis_llr_tdata,
    input logic [LLR_USER_W-1:0] m_axis_llr_tuser,
    input logic m_axis_llr_tlast
);

  // AXI4-Stream: a presented beat stays, unchanged, until it is taken
  tvalid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axis_llr_tvalid && !m_axis_llr_tready) |=> m_axis_llr_tvalid);

  tdata_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axis_llr_tvalid && !m_axis_llr_tready) |=>
      $stable(
      {m_axis_llr_tdata, m_axis_llr_tuser, m_axis_llr_tlast}
  ));

  tvalid_reset_a :
  assert property (@(posedge clk) !rst_n |-> !m_axis_llr_tvalid);

  // Fill level
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) (push && !pop) |-> (32'(count_q) < DEPTH));

  no_write_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (32'(count_q) < DEPTH));

  fill_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  no_write_when_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> advance);

  advance_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_lead == (32'(count_q) < ADVANCE_LIMIT));

  // Our own leaf follows the lead by exactly the tree's depth
  advance_delay_a :
  assert property (@(posedge clk) disable iff (!rst_n) advance == $past(
      advance_lead, ADVANCE_LEAD
  ));

  valid_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid == (count_q != '0));

  // Vectors in flight
  flight_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vec_accept && !pop && !flush) |-> (flight_q != '1));

  flight_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop && !vec_accept && !flush) |-> (flight_q != '0));

  // Flush keeps at most the presented beat and takes no new ones
  flush_no_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !push);

  flush_keeps_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (count_q <= COUNT_W'(1)));

  // A beat is presented from the cycle after its write once the beats ahead of it are taken
  typedef logic [AXIS_OUT_W+LLR_USER_W:0] beat_t;

  beat_t [  DEPTH-1:0] model_q;
  logic  [COUNT_W-1:0] model_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (flush) begin
      model_count_q <= COUNT_W'(m_axis_llr_tvalid && !m_axis_llr_tready);
    end else begin
      if (pop) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) model_q[i] <= model_q[i+1];
      end
      if (push) begin
        model_q[32'(model_count_q)-32'(pop)] <= {beat_llr, beat_user, beat_last};
      end
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // The model's fill counts pushes and pops alone, so a fill of eight cannot alias with empty
  model_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == model_count_q);

  model_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (32'(model_count_q) < DEPTH));

  presented_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_count_q != '0) |->
      m_axis_llr_tvalid && ({m_axis_llr_tdata, m_axis_llr_tuser, m_axis_llr_tlast} == model_q[0]));

  presented_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && ((count_q == '0) || ((count_q == COUNT_W'(1)) && pop)) |=>
      m_axis_llr_tvalid && ({m_axis_llr_tdata, m_axis_llr_tuser, m_axis_llr_tlast} ==
                            $past(
      {beat_llr, beat_user, beat_last}
  )));

endmodule

`ifndef SYNTHESIS
bind lsd_outbuf lsd_outbuf_checker #(
    .DEPTH   (DEPTH),
    .COUNT_W (COUNT_W),
    .FLIGHT_W(FLIGHT_W)
) outbuf_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .advance_lead     (advance_lead),
    .advance          (advance[0]),
    .push             (push),
    .pop              (pop),
    .beat_llr         (beat_llr),
    .beat_user        (beat_user),
    .beat_last        (beat_last),
    .count_q          (count_q),
    .vec_accept       (vec_accept),
    .flight_q         (flight_q),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .m_axis_llr_tlast (m_axis_llr_tlast)
);
`endif

// Output buffer: a beat written in cycle q is presented from q + 1 once the beats ahead are taken.
// The buffer's own leaf comes from the distribution tree, as in the full design.
module lsd_outbuf_latency_formal
  import lsd_pkg::*;
#(
    parameter bit READY_ALWAYS = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  beat_valid,
    input logic [AXIS_OUT_W-1:0] beat_llr,
    input logic [LLR_USER_W-1:0] beat_user,
    input logic                  beat_last,
    input logic                  m_axis_llr_tready,
    input logic                  vec_accept,
    input logic                  pick
);

  localparam int unsigned COUNT_W = 4;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    if (READY_ALWAYS) assume (m_axis_llr_tready);
  end

  logic advance_lead;
  logic m_axis_llr_tvalid;
  logic [AXIS_OUT_W-1:0] m_axis_llr_tdata;
  logic [LLR_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic beat_taken;
  logic vec_job_done;
  logic vec_busy;

  // Distribution tree of one core
  logic [CORE_LEAVES-1:0] core_advance;
  logic [DISPATCH_LEAVES-1:0] dispatch_advance;
  logic [STORE_LEAVES-1:0] store_advance;
  logic [ROTATE_LEAVES-1:0] rotate_advance;
  logic [BACKEND_LEAVES-1:0] backend_advance;
  logic [OUTBUF_LEAVES-1:0] outbuf_advance;

  lsd_advance_tree #(
      .NUM_CORES(1)
  ) tree (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance_lead    (advance_lead),
      .core_advance    (core_advance),
      .dispatch_advance(dispatch_advance),
      .store_advance   (store_advance),
      .rotate_advance  (rotate_advance),
      .backend_advance (backend_advance),
      .outbuf_advance  (outbuf_advance)
  );

  lsd_outbuf dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .beat_valid       (beat_valid),
      .beat_llr         (beat_llr),
      .beat_user        (beat_user),
      .beat_last        (beat_last),
      .advance_lead     (advance_lead),
      .advance          (outbuf_advance),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .vec_accept       (vec_accept),
      .beat_taken       (beat_taken),
      .vec_job_done     (vec_job_done),
      .vec_busy         (vec_busy)
  );

  logic write;
  logic take;
  logic [COUNT_W-1:0] held;

  assign write = dut.push;
  assign take  = m_axis_llr_tvalid && m_axis_llr_tready;
  assign held  = dut.count_q;

  // One tracked beat and the beats ahead of it
  logic tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [AXIS_OUT_W-1:0] llr_q;
  logic [LLR_USER_W-1:0] user_q;
  logic last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q <= '0;
      llr_q <= '0;
      user_q <= '0;
      last_q <= 1'b0;
    end else if (!tracked_q) begin
      if (write && pick) begin
        tracked_q <= 1'b1;
        ahead_q <= held - COUNT_W'(take);
        llr_q <= beat_llr;
        user_q <= beat_user;
        last_q <= beat_last;
      end
    end else if (flush) begin
      // Flush keeps only a presented beat that is not taken in this cycle
      tracked_q <= (ahead_q == '0) && !take;
    end else if (take) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Presented, unchanged, from the cycle after the write or after the last beat ahead is taken
  presented_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q != '0) ||
                   (m_axis_llr_tvalid && (m_axis_llr_tdata == llr_q) &&
                    (m_axis_llr_tuser == user_q) && (m_axis_llr_tlast == last_q)));

  // Without backpressure nothing is ever ahead, so every beat is presented in the next cycle
  no_backpressure_a :
  assert property (@(posedge clk) !rst_n || !READY_ALWAYS || !tracked_q || (ahead_q == '0));

  // Lemmas for the induction
  ahead_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < held));

  logic place_ok;

  always_comb begin
    logic [2:0] place;
    place = dut.rd_ptr_q + 3'(ahead_q);
    place_ok = (dut.mem_q[place].llr == llr_q) && (dut.mem_q[place].user == user_q) &&
        (dut.mem_q[place].last == last_q);
  end

  tracked_place_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || place_ok);

  held_a :
  assert property (@(posedge clk) !rst_n ||
                   ((advance_lead == (held < COUNT_W'(6))) && (m_axis_llr_tvalid == (held != '0)) &&
                    (!READY_ALWAYS || (held <= COUNT_W'(1))) &&
                    (dut.wr_ptr_q == dut.rd_ptr_q + 3'(held))));

  // Tree: every leaf is the lead of two cycles ago
  localparam int unsigned NUM_LEAVES = CORE_LEAVES + DISPATCH_LEAVES + STORE_LEAVES +
      ROTATE_LEAVES + BACKEND_LEAVES + OUTBUF_LEAVES;

  logic [1:0] lead_history_q;
  logic [NUM_LEAVES-1:0] leaves;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lead_history_q <= '1;
    else lead_history_q <= {lead_history_q[0], advance_lead};
  end

  assign leaves = {
    core_advance, dispatch_advance, store_advance, rotate_advance, backend_advance, outbuf_advance
  };

  leaves_equal_a :
  assert property (@(posedge clk) !rst_n || (leaves == '0) || (leaves == '1));

  leaves_delay_a :
  assert property (@(posedge clk) !rst_n || (leaves == {NUM_LEAVES{lead_history_q[1]}}));

  // Never written when full, never above the depth
  no_write_when_full_a :
  assert property (@(posedge clk) !rst_n || !write || (held < COUNT_W'(8)));

  fill_bound_a :
  assert property (@(posedge clk) !rst_n || (held <= COUNT_W'(8)));

  // Lemmas for the induction: the fill that each stage of the tree still allows
  logic [5:0] unit_copies;

  assign unit_copies = {
    tree.core_unit_q,
    tree.dispatch_unit_q,
    tree.store_unit_q,
    tree.rotate_unit_q,
    tree.backend_unit_q,
    tree.outbuf_unit_q
  };

  units_delay_a :
  assert property (@(posedge clk) !rst_n || (unit_copies == {6{lead_history_q[0]}}));

  lead_room_a :
  assert property (@(posedge clk) !rst_n || !lead_history_q[0] || (held <= COUNT_W'(6)));

  leaf_room_a :
  assert property (@(posedge clk) !rst_n || !lead_history_q[1] || (held <= COUNT_W'(7)));

endmodule

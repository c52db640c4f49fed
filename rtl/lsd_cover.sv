// Cover points of the test plan, bound into the top level and the units that hold the events
module lsd_cover
  import lsd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  advance,
    input logic                  flush,
    input logic                  store_rd_valid,
    input logic                  err_unloaded,
    input logic                  m_axis_llr_tvalid,
    input logic                  m_axis_llr_tready,
    input lsd_bank_state_e [1:0] bank_state
);

  logic store_read;

  assign store_read = store_rd_valid && advance && !flush;

  // Freeze in the first, second and third cycle after a store read
  store_freeze_1_c :
  cover property (@(posedge clk) disable iff (!rst_n) store_read ##1 !advance);
  store_freeze_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) store_read ##1 advance ##1 !advance);
  store_freeze_3_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      store_read ##1 advance ##1 advance ##1 !advance);

  unloaded_vector_c :
  cover property (@(posedge clk) disable iff (!rst_n) err_unloaded);

  flush_beat_waiting_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush && m_axis_llr_tvalid && !m_axis_llr_tready);

  // Bank states, either bank
  bank_free_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_state[0] == BANK_FREE || bank_state[1] == BANK_FREE);
  bank_loading_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_state[0] == BANK_LOADING || bank_state[1] == BANK_LOADING);
  bank_ready_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_state[0] == BANK_READY || bank_state[1] == BANK_READY);
  bank_active_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_state[0] == BANK_ACTIVE || bank_state[1] == BANK_ACTIVE);

endmodule

// The cover modules of the units stay in this one file, so the checker list gains one entry
/* verilator lint_off DECLFILENAME */

// Acceptance conditions of the dispatcher
module lsd_dispatch_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       presented,
    input logic [4:0] rule_met
);

  // A condition holds the vector back when it is the only one of the five that fails
  logic [4:0] holds_alone;

  always_comb begin
    for (int i = 0; i < 5; i++) begin
      holds_alone[i] = presented && !rule_met[i] && ((rule_met | (5'd1 << i)) == 5'h1f);
    end
  end

  rule_1_holds_c :
  cover property (@(posedge clk) disable iff (!rst_n) holds_alone[0]);
  rule_2_holds_c :
  cover property (@(posedge clk) disable iff (!rst_n) holds_alone[1]);
  rule_3_holds_c :
  cover property (@(posedge clk) disable iff (!rst_n) holds_alone[2]);
  rule_4_holds_c :
  cover property (@(posedge clk) disable iff (!rst_n) holds_alone[3]);
  rule_5_holds_c :
  cover property (@(posedge clk) disable iff (!rst_n) holds_alone[4]);

endmodule

// Early issues of partial-sort-bypass in one slot
module lsd_slot_cover (
    input logic clk,
    input logic rst_n,
    input logic issue_first,
    input logic issue_second
);

  early_issue_1_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_first);
  early_issue_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_second);

endmodule

// Slot list of a core filled to K entries
module lsd_core_cover (
    input logic clk,
    input logic rst_n,
    input logic list_full
);

  list_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) list_full);

endmodule

// LLR lanes set to the clip value, one side of the bit without a candidate
module lsd_llr_cover
  import lsd_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             stream_valid,
    input logic                             error,
    input logic [LANES_PER_STREAM-1:0]      lane_used,
    input logic [LANES_PER_STREAM-1:0][1:0] found
);

  logic clip_high;
  logic clip_low;

  always_comb begin
    clip_high = 1'b0;
    clip_low  = 1'b0;
    for (int q = 0; q < LANES_PER_STREAM; q++) begin
      if (stream_valid && !error && lane_used[q]) begin
        if (!found[q][1]) clip_high = 1'b1;
        else if (!found[q][0]) clip_low = 1'b1;
      end
    end
  end

  llr_clip_high_c :
  cover property (@(posedge clk) disable iff (!rst_n) clip_high);
  llr_clip_low_c :
  cover property (@(posedge clk) disable iff (!rst_n) clip_low);

endmodule

/* verilator lint_on DECLFILENAME */

`ifndef SYNTHESIS
bind lsd_top lsd_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .advance          (store_advance[0]),
    .flush            (regs_flush),
    .store_rd_valid   (store_rd_valid),
    .err_unloaded     (vec_err_unloaded),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .bank_state       (bank_state)
);

bind lsd_dispatch lsd_dispatch_cover u_dispatch_cover (
    .clk(clk),
    .rst_n(rst_n),
    .presented(s_axis_vec_tvalid && advance[DISPATCH_LEAF_ACCEPT] && vec_bank_ok && !flush),
    .rule_met({
      beat_left_q <= sched.beat_slack,
      root_left_q[NUM_CORES-1] <= limit_q.core,
      slot_left_q[4*NUM_CORES-1] <= limit_q.buffer,
      slot_left_q[2*NUM_CORES-1] <= limit_q.slot,
      ii_left_q == '0
    })
);

bind lsd_slot_ctrl lsd_slot_cover u_slot_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_first (advance && !flush && ctrl_issue && mode_q == MODE_EARLY1),
    .issue_second(advance && !flush && ctrl_issue && mode_q == MODE_EARLY2)
);

bind lsd_core lsd_core_cover u_core_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .list_full(list_write && mrg_list_count == mrg_tag.k)
);

bind lsd_llr lsd_llr_cover u_llr_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_valid(advance && !flush && valid_s8),
    .error       (info_s8.error),
    .lane_used   (info_s8.lane_used),
    .found       (found_s8)
);
`endif

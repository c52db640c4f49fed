// Assertions of the dispatcher, with its own record of the accepted vectors in advance cycles
module lsd_vecpath_checker
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned STORE_DEPTH = 1024,
    parameter int unsigned CORE_W = 3,
    parameter int unsigned QUEUE_DEPTH = 40,
    parameter int unsigned QUEUE_COUNT_W = 6
) (
    input logic clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic advance,
    input logic flush,

    // Handshake and bank control
    input logic                      s_axis_vec_tvalid,
    input logic                      s_axis_vec_tready,
    input logic     [VEC_USER_W-1:0] s_axis_vec_tuser,
    input logic                      s_axis_vec_tlast,
    input logic                      vec_bank_ok,
    input logic     [           2:0] vec_nt,
    input lsd_mod_e                  vec_modulation,
    input logic     [           3:0] vec_k,
    input logic     [           2:0] vec_next_nt,
    input lsd_mod_e                  vec_next_modulation,
    input logic     [           3:0] vec_next_k,
    input logic                      vec_accept,
    input logic                      ready,
    input logic                      rule_ok,

    // Collection
    input logic                     push,
    input logic                     pop,
    input logic [QUEUE_COUNT_W-1:0] queue_count_q,
    input logic [             31:0] queue_rd_pointer,
    input logic [             31:0] queue_wr_pointer,
    input logic [        SUB_W-1:0] head_subcarrier,
    input logic                     head_last,
    input logic [       CORE_W-1:0] head_core,
    input logic                     head_slot,
    input logic                     phase,

    // Registers of the path
    input logic [4095:0] path_state
);

  localparam int unsigned MAX_HISTORY = 4 * NUM_CORES;

  typedef struct {
    longint accept;
    longint t;
    longint finish;
    longint s1;
    longint ii;
    longint latency;
  } vector_t;

  typedef struct {
    longint collect;
    logic [SUB_W-1:0] subcarrier;
    logic last;
    int unsigned core;
    int unsigned slot;
  } collect_t;

  longint now;
  int unsigned number;
  vector_t history[$];
  collect_t pending[$];

  // Conditions 1 to 5 for the next vector with configuration cfg, accepted now
  function automatic logic rule_holds(input logic [2:0] cfg_nt, input lsd_mod_e modulation,
                                      input logic [3:0] k);
    longint latency;
    longint t;
    longint s;
    longint nt;
    int unsigned slot;
    int unsigned size;
    logic holds;
    nt = longint'(cfg_nt);
    latency = longint'(calc_l(int'(cfg_nt), modulation, int'(k)));
    slot = (number / NUM_CORES) % 2;
    t = now + nt + 6;
    s = t + 12 + ((t + 12 + longint'(slot)) % 2);
    size = history.size();
    holds = 1'b1;
    if (size >= 1) begin
      if (now < history[size-1].accept + history[size-1].ii) holds = 1'b0;
      if (now + latency < history[size-1].accept + history[size-1].latency + nt) holds = 1'b0;
    end
    if (number >= NUM_CORES && size >= NUM_CORES) begin
      if (t < history[size-NUM_CORES].t + (history[size-NUM_CORES].s1 + 1) / 2) holds = 1'b0;
    end
    if (number >= 2 * NUM_CORES && size >= 2 * NUM_CORES) begin
      if (s < history[size-2*NUM_CORES].finish) holds = 1'b0;
    end
    if (number >= 4 * NUM_CORES && size >= 4 * NUM_CORES) begin
      if (t < history[size-4*NUM_CORES].finish) holds = 1'b0;
    end
    return holds;
  endfunction

  // Records of accepted vectors, and the model checks against the records so far
  always @(posedge clk or negedge rst_n) begin
    lsd_timing_t timing;
    vector_t vector;
    int unsigned nt;
    int unsigned slot;
    logic rule_expected;
    logic collect_expected;
    if (!rst_n) begin
      now <= 0;
      number <= 0;
      history.delete();
      pending.delete();
    end else begin
      rule_expected = rule_holds(vec_nt, vec_modulation, vec_k);
      collect_expected = (pending.size() != 0) && (pending[0].collect == now);

      if (advance && !flush) begin
        rule_exact_a :
        assert (rule_ok == rule_expected)
        else $error("acceptance rule %0b, expected %0b", rule_ok, rule_expected);
        collect_exact_a :
        assert (pop == collect_expected)
        else $error("collection %0b, expected %0b", pop, collect_expected);
      end
      ready_exact_a : assert (ready == (advance && vec_bank_ok && !flush && rule_expected));
      if (pop && pending.size() != 0) begin
        collect_order_a :
        assert (head_subcarrier == pending[0].subcarrier && head_last == pending[0].last &&
                32'(head_core) == pending[0].core && 32'(head_slot) == pending[0].slot);
      end
      if (pending.size() != 0) begin
        collect_not_missed_a : assert (pending[0].collect >= now);
      end
      phase_a : assert (phase == now[0]);

      if (advance) begin
        now <= now + 1;
      end
      if (flush) begin
        number <= 0;
        history.delete();
        pending.delete();
      end else if (advance) begin
        if (pop) begin
          void'(pending.pop_front());
        end
        if (vec_accept) begin
          nt = int'(vec_nt);
          slot = (number / NUM_CORES) % 2;
          timing = timing_of(nt, vec_modulation, int'(vec_k), NUM_CORES);
          vector.accept = now;
          vector.t = now + longint'(nt) + 6;
          vector.finish = vector.t + 12 + ((vector.t + 12 + longint'(slot)) % 2) +
              2 * longint'(timing.p);
          vector.s1 = longint'(timing.s1);
          vector.ii = longint'(timing.ii);
          vector.latency = longint'(timing.l);
          history.push_back(vector);
          if (history.size() > MAX_HISTORY) begin
            void'(history.pop_front());
          end
          pending.push_back('{collect: vector.t + 18 + 2 * longint'(timing.p),
                            subcarrier: s_axis_vec_tuser, last: s_axis_vec_tlast,
                            core: number % NUM_CORES, slot: slot});
          number <= number + 1;
        end
      end
    end
  end

  // Twins of the formal proofs, kept in registers so that sampling needs no care
  localparam int unsigned DUE_W = 256;
  localparam int unsigned ELAPSED_W = 9;
  localparam logic [ELAPSED_W-1:0] LONG_AGO = '1;
  localparam int unsigned TAG_DEPTH = QUEUE_DEPTH + 4;

  typedef struct packed {
    logic [2:0] nt;
    logic [7:0] p;
    logic [3:0] s1;
    logic [7:0] ii;
    logic [8:0] l;
    logic       ph;
  } figures_t;

  typedef struct packed {
    logic [SUB_W-1:0]  subcarrier;
    logic              last;
    logic [CORE_W-1:0] core;
    logic              slot;
  } tag_t;

  function automatic int unsigned slot_end(input logic [2:0] nt, input logic ph,
                                           input logic [7:0] p);
    return 32'(nt) + 18 + 32'(ph) + 2 * 32'(p);
  endfunction

  function automatic logic [ELAPSED_W-1:0] older(input logic [ELAPSED_W-1:0] elapsed);
    return (elapsed == LONG_AGO) ? elapsed : elapsed + 1'b1;
  endfunction

  logic phase_q;
  logic [31:0] number_q;
  logic [DUE_W-1:0] collect_due_q;
  figures_t now_figures;
  figures_t [MAX_HISTORY-1:0] figures_q;
  logic [MAX_HISTORY-1:0][ELAPSED_W-1:0] elapsed_q;
  tag_t [TAG_DEPTH-1:0] tag_q;
  logic [$clog2(TAG_DEPTH)-1:0] tag_wr_q;
  logic [$clog2(TAG_DEPTH)-1:0] tag_rd_q;
  tag_t head_tag;
  logic rule_1;
  logic rule_2;
  logic rule_3;
  logic rule_4;
  logic rule_5;

  always_comb begin
    lsd_timing_t timing;
    timing = timing_of(int'(vec_nt), vec_modulation, int'(vec_k), NUM_CORES);
    now_figures.nt = vec_nt;
    now_figures.p = timing.p;
    now_figures.s1 = timing.s1;
    now_figures.ii = timing.ii;
    now_figures.l = timing.l;
    now_figures.ph = phase_q ^ vec_nt[0] ^ 1'((number_q / NUM_CORES) % 2);
  end

  // Conditions 1 to 5 against u, y, w and x of the interface document, at t = a + Nt + 6
  localparam int unsigned U = 0;
  localparam int unsigned Y = NUM_CORES - 1;
  localparam int unsigned W = 2 * NUM_CORES - 1;
  localparam int unsigned X = MAX_HISTORY - 1;

  always_comb begin
    rule_1 = elapsed_q[U] == LONG_AGO || 32'(elapsed_q[U]) >= 32'(figures_q[U].ii);
    rule_2 = elapsed_q[W] == LONG_AGO ||
        32'(elapsed_q[W]) + 32'(now_figures.nt) + 18 + 32'(now_figures.ph) >=
        slot_end(figures_q[W].nt, figures_q[W].ph, figures_q[W].p);
    rule_3 = elapsed_q[X] == LONG_AGO || 32'(elapsed_q[X]) + 32'(now_figures.nt) + 6 >=
        slot_end(figures_q[X].nt, figures_q[X].ph, figures_q[X].p);
    rule_4 = elapsed_q[Y] == LONG_AGO ||
        32'(elapsed_q[Y]) + 32'(now_figures.nt) >=
        32'(figures_q[Y].nt) + (32'(figures_q[Y].s1) + 1) / 2;
    rule_5 = elapsed_q[U] == LONG_AGO ||
        32'(elapsed_q[U]) + 32'(now_figures.l) >= 32'(figures_q[U].l) + 32'(now_figures.nt);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (advance) begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q <= '0;
      collect_due_q <= '0;
      elapsed_q <= {MAX_HISTORY{LONG_AGO}};
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else if (flush) begin
      number_q <= '0;
      collect_due_q <= '0;
      elapsed_q <= {MAX_HISTORY{LONG_AGO}};
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else if (advance) begin
      collect_due_q <= (collect_due_q >> 1) |
          (vec_accept ? DUE_W'(1) << (32'(vec_nt) + 2 * 32'(now_figures.p) + 23) : '0);
      if (vec_accept) begin
        number_q <= number_q + 1;
        elapsed_q[0] <= ELAPSED_W'(1);
        for (int i = 1; i < MAX_HISTORY; i++) elapsed_q[i] <= older(elapsed_q[i-1]);
        tag_wr_q <= (32'(tag_wr_q) == TAG_DEPTH - 1) ? '0 : tag_wr_q + 1'b1;
      end else begin
        for (int i = 0; i < MAX_HISTORY; i++) elapsed_q[i] <= older(elapsed_q[i]);
      end
      if (pop) begin
        tag_rd_q <= (32'(tag_rd_q) == TAG_DEPTH - 1) ? '0 : tag_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && vec_accept) begin
      figures_q[0] <= now_figures;
      for (int i = 1; i < MAX_HISTORY; i++) figures_q[i] <= figures_q[i-1];
      tag_q[tag_wr_q] <= '{
          subcarrier: s_axis_vec_tuser,
          last: s_axis_vec_tlast,
          core: CORE_W'(number_q % NUM_CORES),
          slot: 1'((number_q / NUM_CORES) % 2)
      };
    end
  end

  assign head_tag = tag_q[tag_rd_q];

  // Collection exactly Nt + 2P + 24 advance cycles after acceptance, in acceptance order
  collect_on_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) advance && !flush |-> pop == collect_due_q[0]);

  collect_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> (head_subcarrier == head_tag.subcarrier) && (head_last == head_tag.last) &&
      (head_core == head_tag.core) && (head_slot == head_tag.slot));

  rule_1_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_accept |-> rule_1);

  rule_2_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_accept |-> rule_2);

  rule_3_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_accept |-> rule_3);

  rule_4_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_accept |-> rule_4);

  rule_5_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_accept |-> rule_5);

  // Low in reset and in the first cycle after the release, high from the second on
  logic released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  rule_needed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_q && advance && vec_bank_ok && !flush &&
      rule_1 && rule_2 && rule_3 && rule_4 && rule_5 |-> s_axis_vec_tready);

  // Acceptance
  accept_needs_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_accept |-> (advance && vec_bank_ok && !flush && s_axis_vec_tvalid && s_axis_vec_tready));

  flush_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_q && flush |-> (s_axis_vec_tready && !vec_accept));

  subcarrier_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_accept |-> (32'(s_axis_vec_tuser) < STORE_DEPTH));

  // No tready in reset, whatever the other units drive
  reset_not_ready_a :
  assert property (@(posedge clk) !rst_n |-> !s_axis_vec_tready);

  first_cycle_not_ready_a :
  assert property (@(posedge clk) !released_q |-> !s_axis_vec_tready);

  // Queue bounds
  queue_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !pop) |-> (32'(queue_count_q) < QUEUE_DEPTH));

  queue_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (queue_count_q != '0));

  queue_rd_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_rd_pointer < QUEUE_DEPTH);

  queue_wr_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_wr_pointer < QUEUE_DEPTH);

  // The schedule figures are looked up from the configuration announced a cycle before, and from
  // the reset configuration in the first cycle after reset
  cfg_after_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> ({vec_nt, vec_modulation, vec_k} == {CFG_RESET.nt, CFG_RESET.modulation, CFG_RESET.k}));

  cfg_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ({vec_nt, vec_modulation, vec_k} == $past(
      {vec_next_nt, vec_next_modulation, vec_next_k}
  )));

  // Frozen while advance is low
  frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) (!advance && !flush) |=> $stable(
      path_state
  ));

endmodule

`ifndef SYNTHESIS
bind lsd_dispatch lsd_vecpath_checker #(
    .NUM_CORES    (NUM_CORES),
    .STORE_DEPTH  (STORE_DEPTH),
    .CORE_W       (CORE_W),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) vecpath_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance[DISPATCH_LEAF_ACCEPT]),
    .flush(flush),
    .s_axis_vec_tvalid(s_axis_vec_tvalid),
    .s_axis_vec_tready(s_axis_vec_tready),
    .s_axis_vec_tuser(s_axis_vec_tuser),
    .s_axis_vec_tlast(s_axis_vec_tlast),
    .vec_bank_ok(vec_bank_ok),
    .vec_nt(vec_cfg.nt),
    .vec_modulation(vec_cfg.modulation),
    .vec_k(vec_cfg.k),
    .vec_next_nt(vec_cfg_next.nt),
    .vec_next_modulation(vec_cfg_next.modulation),
    .vec_next_k(vec_cfg_next.k),
    .vec_accept(vec_accept),
    .ready(ready),
    .rule_ok(rule_ok),
    .push(push),
    .pop(pop),
    .queue_count_q(queue_count_q),
    .queue_rd_pointer(32'(queue_rd_q)),
    .queue_wr_pointer(32'(queue_wr_q)),
    .head_subcarrier(head.side.subcarrier),
    .head_last(head.side.last),
    .head_core(head.core),
    .head_slot(head.slot),
    .phase(phase),
    .path_state(4096'({
      time_q,
      ii_left_q,
      beat_left_q,
      slot_left_q,
      root_left_q,
      core_q,
      slot_q,
      first_q,
      stage_valid_q,
      stage_q,
      tag_q,
      tag_wr_q,
      tag_rd_q,
      ctx_valid_q,
      ctx_slot_q,
      ctx_q,
      queue_wr_q,
      queue_rd_q,
      queue_count_q,
      be_valid_q,
      be_list_q,
      be_side_q
    }))
);
`endif

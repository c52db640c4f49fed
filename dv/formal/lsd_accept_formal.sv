// Acceptance rule: conditions 1 to 5 of the interface document hold at every accepted vector
module lsd_accept_formal
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 1,
    parameter int unsigned NT_A = 1,
    parameter int unsigned MOD_A = 0,
    parameter int unsigned K_A = 4,
    parameter int unsigned NT_B = 2,
    parameter int unsigned MOD_B = 1,
    parameter int unsigned K_B = 8
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     advance,
    input logic                                                     flush,
    input logic                                                     s_axis_vec_tvalid,
    input logic            [ AXIS_IN_W-1:0]                         s_axis_vec_tdata,
    input logic            [VEC_USER_W-1:0]                         s_axis_vec_tuser,
    input logic                                                     s_axis_vec_tlast,
    input logic                                                     vec_bank_ok,
    input logic                                                     vec_bank,
    input logic                                                     cfg_select,
    input lsd_chan_entry_t                                          store_entry,
    input logic                                                     store_loaded,
    input logic                                                     rot_out_valid,
    input lsd_ctx_t                                                 rot_out_ctx,
    input lsd_cand_list_t  [ NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list
);

  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned NUMBER_W = CORE_W + 1;
  localparam int unsigned HISTORY = 4 * NUM_CORES;
  localparam int unsigned ELAPSED_W = 9;
  localparam logic [ELAPSED_W-1:0] LONG_AGO = '1;

  function automatic lsd_cfg_t make_cfg(input int unsigned nt, input int unsigned modulation,
                                        input int unsigned k);
    lsd_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.nt = 3'(nt);
    cfg.nr = 3'(nt);
    cfg.modulation = lsd_mod_e'(modulation);
    cfg.k = 4'(k);
    return cfg;
  endfunction

  localparam lsd_cfg_t CFG_A = make_cfg(NT_A, MOD_A, K_A);
  localparam lsd_cfg_t CFG_B = make_cfg(NT_B, MOD_B, K_B);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // We hold advance high here. The freeze proof shows that a low advance holds every register of
  // the dispatcher, so these counts in clock cycles are the same counts in advance cycles.
  always_comb assume (advance);

  // The configuration is chosen a cycle ahead, as the bank control announces it, and starts from
  // configuration A after reset
  logic cfg_select_q;
  lsd_cfg_t vec_cfg;
  lsd_cfg_t vec_cfg_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_select_q <= 1'b0;
    end else begin
      cfg_select_q <= cfg_select;
    end
  end

  assign vec_cfg = cfg_select_q ? CFG_B : CFG_A;
  assign vec_cfg_next = cfg_select ? CFG_B : CFG_A;

  logic s_axis_vec_tready;
  logic vec_accept;
  logic vec_first;
  logic vec_last;
  logic vec_bank_release;
  logic vec_release_bank;
  logic err_unloaded;
  logic phase;
  logic store_rd_valid;
  logic store_rd_bank;
  logic [SUB_W-1:0] store_rd_subcarrier;
  logic rot_in_valid;
  logic [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh;
  logic [NUM_R-1:0][R_W-1:0] rot_in_r;
  lsd_iq_t [MAX_NR-1:0] rot_in_y;
  logic [2:0] rot_in_nt;
  logic [2:0] rot_in_nr;
  lsd_mod_e rot_in_modulation;
  logic [3:0] rot_in_k;
  logic [NUM_CORES-1:0] core_ctx_valid;
  logic core_ctx_slot;
  lsd_ctx_t core_ctx;
  logic be_valid;
  lsd_cand_list_t be_list;
  lsd_side_t be_side;

  lsd_dispatch #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(64)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            ({DISPATCH_LEAVES{advance}}),
      .flush              (flush),
      .s_axis_vec_tvalid  (s_axis_vec_tvalid),
      .s_axis_vec_tready  (s_axis_vec_tready),
      .s_axis_vec_tdata   (s_axis_vec_tdata),
      .s_axis_vec_tuser   (s_axis_vec_tuser),
      .s_axis_vec_tlast   (s_axis_vec_tlast),
      .vec_bank_ok        (vec_bank_ok),
      .vec_bank           (vec_bank),
      .vec_cfg            (vec_cfg),
      .vec_cfg_next       (vec_cfg_next),
      .vec_accept         (vec_accept),
      .vec_first          (vec_first),
      .vec_last           (vec_last),
      .vec_bank_release   (vec_bank_release),
      .vec_release_bank   (vec_release_bank),
      .err_unloaded       (err_unloaded),
      .phase              (phase),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded),
      .rot_in_valid       (rot_in_valid),
      .rot_in_qh          (rot_in_qh),
      .rot_in_r           (rot_in_r),
      .rot_in_y           (rot_in_y),
      .rot_in_nt          (rot_in_nt),
      .rot_in_nr          (rot_in_nr),
      .rot_in_modulation  (rot_in_modulation),
      .rot_in_k           (rot_in_k),
      .rot_out_valid      (rot_out_valid),
      .rot_out_ctx        (rot_out_ctx),
      .core_ctx_valid     (core_ctx_valid),
      .core_ctx_slot      (core_ctx_slot),
      .core_ctx           (core_ctx),
      .cand_list          (cand_list),
      .be_valid           (be_valid),
      .be_list            (be_list),
      .be_side            (be_side)
  );

  // Figures of the vector that would be accepted now
  typedef struct packed {
    logic [2:0] nt;
    logic [7:0] p;
    logic [3:0] s1;
    logic [7:0] ii;
    logic [8:0] l;
    logic       ph;
  } figures_t;

  lsd_timing_t timing_a;
  lsd_timing_t timing_b;
  figures_t now_figures;
  logic phase_q;
  logic [NUMBER_W-1:0] number_q;
  logic slot;

  assign timing_a = timing_of(NT_A, lsd_mod_e'(MOD_A), K_A, NUM_CORES);
  assign timing_b = timing_of(NT_B, lsd_mod_e'(MOD_B), K_B, NUM_CORES);
  assign slot = 1'((32'(number_q) / NUM_CORES) % 2);

  always_comb begin
    lsd_timing_t timing;
    timing = cfg_select_q ? timing_b : timing_a;
    now_figures.nt = vec_cfg.nt;
    now_figures.p = timing.p;
    now_figures.s1 = timing.s1;
    now_figures.ii = timing.ii;
    now_figures.l = timing.l;
    // s = a + Nt + 18 + ph has the parity of the slot
    now_figures.ph = phase_q ^ vec_cfg.nt[0] ^ slot;
  end

  // Advance cycle parity, vector number, and the accepted vectors, newest first
  figures_t [HISTORY-1:0] history_q;
  logic [HISTORY-1:0][ELAPSED_W-1:0] elapsed_q;

  function automatic logic [ELAPSED_W-1:0] older(input logic [ELAPSED_W-1:0] elapsed);
    return (elapsed == LONG_AGO) ? elapsed : elapsed + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (advance) begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q  <= '0;
      elapsed_q <= {HISTORY{LONG_AGO}};
    end else if (flush) begin
      number_q  <= '0;
      elapsed_q <= {HISTORY{LONG_AGO}};
    end else if (advance) begin
      if (vec_accept) begin
        number_q <= (32'(number_q) == 2 * NUM_CORES - 1) ? '0 : number_q + 1'b1;
        elapsed_q[0] <= ELAPSED_W'(1);
        for (int i = 1; i < HISTORY; i++) elapsed_q[i] <= older(elapsed_q[i-1]);
      end else begin
        for (int i = 0; i < HISTORY; i++) elapsed_q[i] <= older(elapsed_q[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && vec_accept) begin
      history_q[0] <= now_figures;
      for (int i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
    end
  end

  // Times after acceptance: t at Nt + 6, the slot free again at Nt + 18 + ph + 2P
  function automatic int unsigned arrive(input figures_t figures);
    return 32'(figures.nt) + 6;
  endfunction

  function automatic int unsigned slot_end(input figures_t figures);
    return 32'(figures.nt) + 18 + 32'(figures.ph) + 2 * 32'(figures.p);
  endfunction

  // u is the previous vector, y the previous of the same core, w and x the last two of the slot
  logic rule_1;
  logic rule_2;
  logic rule_3;
  logic rule_4;
  logic rule_5;

  always_comb begin
    figures_t u;
    figures_t y;
    figures_t w;
    figures_t x;
    int unsigned since_u;
    int unsigned since_y;
    int unsigned since_w;
    int unsigned since_x;
    u = history_q[0];
    y = history_q[NUM_CORES-1];
    w = history_q[2*NUM_CORES-1];
    x = history_q[HISTORY-1];
    since_u = 32'(elapsed_q[0]);
    since_y = 32'(elapsed_q[NUM_CORES-1]);
    since_w = 32'(elapsed_q[2*NUM_CORES-1]);
    since_x = 32'(elapsed_q[HISTORY-1]);
    rule_1 = elapsed_q[0] == LONG_AGO || since_u >= 32'(u.ii);
    rule_2 = elapsed_q[2*NUM_CORES-1] == LONG_AGO ||
        since_w + 32'(now_figures.nt) + 18 + 32'(now_figures.ph) >= slot_end(w);
    rule_3 = elapsed_q[HISTORY-1] == LONG_AGO || since_x + arrive(now_figures) >= slot_end(x);
    rule_4 = elapsed_q[NUM_CORES-1] == LONG_AGO ||
        since_y + arrive(now_figures) >= arrive(y) + (32'(y.s1) + 1) / 2;
    rule_5 = elapsed_q[0] == LONG_AGO ||
        since_u + 32'(now_figures.l) >= 32'(u.l) + 32'(now_figures.nt);
  end

  rule_1_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || rule_1);

  rule_2_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || rule_2);

  rule_3_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || rule_3);

  rule_4_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || rule_4);

  rule_5_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || rule_5);

  // No tready in the first cycle after the release, whatever the bank and the rules show
  logic released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  first_cycle_a :
  assert property (@(posedge clk) released_q || !s_axis_vec_tready);

  // And from the second cycle on the input is not held back once every condition holds
  rule_needed_a :
  assert property (@(posedge clk) !released_q || flush || !vec_bank_ok ||
                   !(rule_1 && rule_2 && rule_3 && rule_4 && rule_5) || s_axis_vec_tready);

  // Lemmas for the induction: the dispatcher's down-counters against the history
  function automatic logic [ELAPSED_W-1:0] left(input int unsigned total,
                                                input logic [ELAPSED_W-1:0] elapsed);
    return (elapsed == LONG_AGO || 32'(elapsed) >= total) ? '0 : ELAPSED_W'(total - 32'(elapsed));
  endfunction

  function automatic logic known(input figures_t figures, input lsd_timing_t timing,
                                 input int unsigned nt);
    return (32'(figures.nt) == nt) && (figures.p == timing.p) && (figures.s1 == timing.s1) &&
        (figures.ii == timing.ii) && (figures.l == timing.l);
  endfunction

  logic counters_ok;

  always_comb begin
    counters_ok = (dut.time_q[0] == phase_q) && (dut.slot_q == slot) &&
        (32'(number_q) < 2 * NUM_CORES) &&
        (32'(dut.core_q) == 32'(number_q) % NUM_CORES) &&
        (dut.ii_left_q == left(32'(history_q[0].ii), elapsed_q[0])) &&
        (dut.beat_left_q == left(32'(history_q[0].l), elapsed_q[0]));
    for (int unsigned i = 0; i < HISTORY; i++) begin
      if (dut.slot_left_q[i] != left(slot_end(history_q[i]), elapsed_q[i])) counters_ok = 1'b0;
      if (elapsed_q[i] != LONG_AGO && (history_q[i].nt == '0 || history_q[i].ph !=
          1'((32'(history_q[i].nt) + 32'(elapsed_q[i]) + 32'(phase_q) +
              ((32'(number_q) + HISTORY - 1 - i) % (2 * NUM_CORES)) / NUM_CORES) % 2))) begin
        counters_ok = 1'b0;
      end
      if (elapsed_q[i] != LONG_AGO && !known(
              history_q[i], timing_a, NT_A
          ) && !known(
              history_q[i], timing_b, NT_B
          )) begin
        counters_ok = 1'b0;
      end
      if (i > 0 && elapsed_q[i] != LONG_AGO && elapsed_q[i] <= elapsed_q[i-1]) counters_ok = 1'b0;
      if (i > 0 && elapsed_q[i-1] == LONG_AGO && elapsed_q[i] != LONG_AGO) counters_ok = 1'b0;
    end
    for (int unsigned i = 0; i < NUM_CORES; i++) begin
      if (dut.root_left_q[i] != left(
              arrive(history_q[i]) + (32'(history_q[i].s1) + 1) / 2, elapsed_q[i]
          )) begin
        counters_ok = 1'b0;
      end
    end
  end

  counters_a :
  assert property (@(posedge clk) !rst_n || counters_ok);

  // Lemma for the induction: the dispatcher's registered figures are those of vec_cfg
  logic figures_ok;

  always_comb begin
    logic [8:0] nt;
    nt = 9'(now_figures.nt);
    figures_ok = (dut.sched_q.ii_left == 9'(now_figures.ii) - 9'd1) &&
        (dut.sched_q.beat_left == now_figures.l - 9'd1) &&
        (dut.sched_q.slot_left == nt + 9'd17 + 9'(2 * now_figures.p)) &&
        (dut.sched_q.root_left == nt + 9'd5 + 9'((32'(now_figures.s1) + 1) / 2)) &&
        (dut.sched_q.beat_slack == now_figures.l - nt) &&
        (dut.sched_q.collect_wait == now_figures.l - nt - 9'd10) &&
        (dut.limit_q.slot == nt + 9'd19) && (dut.limit_q.buffer == nt + 9'd6) &&
        (dut.limit_q.core == nt + 9'd6);
  end

  figures_a :
  assert property (@(posedge clk) !rst_n || figures_ok);

endmodule

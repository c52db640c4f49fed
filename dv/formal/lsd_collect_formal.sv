// Dispatcher collection: the time of each vector's collection and the order of the queue
module lsd_collect_formal
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 1,
    parameter int unsigned NT = 1,
    parameter int unsigned MODULATION = 0,
    parameter int unsigned K = 4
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
    input lsd_chan_entry_t                                          store_entry,
    input logic                                                     store_loaded,
    input logic                                                     rot_out_valid,
    input lsd_ctx_t                                                 rot_out_ctx,
    input lsd_cand_list_t  [ NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list,
    input logic                                                     pick
);

  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned TIME_W = 9;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned NUM_STAGES = 3;
  localparam int unsigned QUEUE_DEPTH = 4 * NUM_CORES + 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned NUMBER_W = CORE_W + 1;
  // Advance cycles from acceptance to collection, and between two acceptances
  localparam int unsigned OFFSET = NT + 2 * calc_p(NT, lsd_mod_e'(MODULATION), K) + 24;
  localparam int unsigned II = calc_ii(NT, lsd_mod_e'(MODULATION), K, NUM_CORES);

  localparam lsd_cfg_t CFG = '{
      llr_clip: 7'd127,
      llr_shift: 4'd0,
      k: 4'(K),
      modulation: lsd_mod_e'(MODULATION),
      nr: 3'(NT),
      nt: 3'(NT)
  };

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // We hold advance high here. The freeze proof shows that a low advance holds every register of
  // the dispatcher, so these counts in clock cycles are the same counts in advance cycles.
  always_comb assume (advance);

  // As the bank control does, the configuration shows the reset value in the first cycle after
  // reset, when no bank is ready, and CFG from then on
  logic shown_q;
  lsd_cfg_t vec_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= 1'b1;
    end
  end

  assign vec_cfg = shown_q ? CFG : CFG_RESET;

  always_comb begin
    if (!shown_q) assume (!vec_bank_ok);
  end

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
      .vec_cfg_next       (CFG),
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

  // Design state read by the lemmas
  logic pop;
  logic push;
  logic [TIME_W-1:0] time_now;
  logic [NUM_STAGES-1:0] stage_valid;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  assign pop = dut.pop;
  assign push = dut.push;
  assign time_now = dut.time_q;
  assign stage_valid = dut.stage_valid_q;
  assign queue_rd = dut.queue_rd_q;
  assign queue_count = dut.queue_count_q;

  function automatic logic [TIME_W-1:0] cycles_to(input logic [TIME_W-1:0] collect,
                                                  input logic [TIME_W-1:0] now);
    return collect - now;
  endfunction

  function automatic logic [QUEUE_PTR_W-1:0] queue_index(input logic [QUEUE_PTR_W-1:0] rd,
                                                         input int unsigned offset);
    return QUEUE_PTR_W'((32'(rd) + offset) % QUEUE_DEPTH);
  endfunction

  // Vector number and vectors in flight
  logic [NUMBER_W-1:0] number_q;
  logic [ COUNT_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q <= '0;
      flight_q <= '0;
    end else if (flush) begin
      number_q <= '0;
      flight_q <= '0;
    end else begin
      if (vec_accept) begin
        number_q <= (32'(number_q) == 2 * NUM_CORES - 1) ? '0 : number_q + 1'b1;
      end
      flight_q <= flight_q + COUNT_W'(vec_accept) - COUNT_W'(pop);
    end
  end

  // One tracked vector: its cycles to collection, the vectors ahead of it and its side data
  logic tracked_q;
  logic [TIME_W-1:0] wait_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [SUB_W-1:0] subcarrier_q;
  logic last_q;
  logic [NUMBER_W-1:0] tracked_number_q;
  logic tracked_pop;

  assign tracked_pop = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      wait_q <= '0;
      ahead_q <= '0;
      subcarrier_q <= '0;
      last_q <= 1'b0;
      tracked_number_q <= '0;
    end else if (flush) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (vec_accept && pick) begin
        tracked_q <= 1'b1;
        wait_q <= TIME_W'(OFFSET - 1);
        ahead_q <= flight_q - COUNT_W'(pop);
        subcarrier_q <= s_axis_vec_tuser;
        last_q <= s_axis_vec_tlast;
        tracked_number_q <= number_q;
      end
    end else begin
      if (tracked_pop) begin
        tracked_q <= 1'b0;
      end
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (pop && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  logic [CORE_W-1:0] tracked_core;
  logic tracked_slot;

  assign tracked_core = CORE_W'(32'(tracked_number_q) % NUM_CORES);
  assign tracked_slot = 1'((32'(tracked_number_q) / NUM_CORES) % 2);

  // Collection time
  collect_not_early_a :
  assert property (@(posedge clk) !rst_n || !tracked_pop || (wait_q == '0));

  collect_on_time_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || flush || (wait_q != '0) || tracked_pop);

  // The collection register, which is the back end's input, holds the list from c + 1
  logic tracked_popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_popped_q <= 1'b0;
    end else begin
      tracked_popped_q <= tracked_pop && !flush;
    end
  end

  handoff_a :
  assert property (@(posedge clk) !rst_n || !tracked_popped_q || flush || be_valid);

  // Order and contents of the queue
  collect_order_a :
  assert property (@(posedge clk) !rst_n || !tracked_pop ||
                   ((dut.head.side.subcarrier == subcarrier_q) && (dut.head.side.last == last_q) &&
                    (dut.head.core == tracked_core) && (dut.head.slot == tracked_slot)));

  queue_no_underflow_a :
  assert property (@(posedge clk) !rst_n || !pop || (queue_count != '0));

  queue_no_overflow_a :
  assert property (@(posedge clk) !rst_n || !push || pop || (32'(queue_count) < QUEUE_DEPTH));

  // Lemmas for the induction: the tracked vector's place, and the queue sorted by collection time
  logic stage_place_ok;
  logic queue_place_ok;
  logic order_ok;

  always_comb begin
    int unsigned newer;
    logic [QUEUE_PTR_W-1:0] index;
    logic [TIME_W-1:0] left;
    logic [TIME_W-1:0] previous;
    logic have_previous;

    stage_place_ok = 1'b1;
    newer = 0;
    for (int j = NUM_STAGES - 1; j >= 0; j--) begin
      if (tracked_q && 32'(wait_q) == OFFSET - 1 - j) begin
        if (!stage_valid[j] || cycles_to(
                dut.stage_q[j].collect, time_now
            ) != wait_q || dut.stage_q[j].subcarrier != subcarrier_q || dut.stage_q[j].last !=
                last_q || dut.stage_q[j].core != tracked_core || dut.stage_q[j].slot !=
                tracked_slot || 32'(ahead_q) != 32'(queue_count) + newer) begin
          stage_place_ok = 1'b0;
        end
      end
      newer = newer + 32'(stage_valid[j]);
    end

    index = queue_index(queue_rd, 32'(ahead_q));
    queue_place_ok = !tracked_q || 32'(wait_q) >= OFFSET - NUM_STAGES ||
        (32'(ahead_q) < 32'(queue_count) &&
         cycles_to(dut.queue_q[index].collect, time_now) == wait_q && dut.queue_q[
        index].side.subcarrier == subcarrier_q && dut.queue_q[index].side.last == last_q &&
        dut.queue_q[index].core == tracked_core && dut.queue_q[index].slot == tracked_slot);

    // Oldest first: the queue, then the stages from the last to the first
    order_ok = 1'b1;
    have_previous = 1'b0;
    previous = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < 32'(queue_count)) begin
        left = cycles_to(dut.queue_q[queue_index(queue_rd, i)].collect, time_now);
        if (32'(left) > OFFSET - NUM_STAGES - 1) order_ok = 1'b0;
        if (have_previous && 32'(left) < 32'(previous) + II) order_ok = 1'b0;
        have_previous = 1'b1;
        previous = left;
      end
    end
    for (int j = NUM_STAGES - 1; j >= 0; j--) begin
      if (stage_valid[j]) begin
        left = cycles_to(dut.stage_q[j].collect, time_now);
        if (32'(left) != OFFSET - 1 - j) order_ok = 1'b0;
        if (have_previous && 32'(left) < 32'(previous) + II) order_ok = 1'b0;
        have_previous = 1'b1;
        previous = left;
      end
    end
    if (dut.ii_left_q != '0 && (!have_previous || 32'(previous) != OFFSET - II + 32'(dut.ii_left_q)))
      order_ok = 1'b0;
    if (have_previous && 32'(previous) > OFFSET - II + 32'(dut.ii_left_q)) order_ok = 1'b0;
  end

  queue_pointers_a :
  assert property (@(posedge clk) !rst_n || (dut.queue_wr_q == queue_index(
      queue_rd, 32'(queue_count)
  )) && (32'(queue_count) <= QUEUE_DEPTH) && (32'(queue_rd) < QUEUE_DEPTH));

  flight_count_a :
  assert property (@(posedge clk) !rst_n || 32'(flight_q) == 32'(queue_count) + $countones(
      stage_valid
  ));

  number_a :
  assert property (@(posedge clk) !rst_n ||
                   (32'(dut.core_q) == 32'(number_q) % NUM_CORES &&
                    32'(dut.slot_q) == (32'(number_q) / NUM_CORES) % 2));

  stage_place_a :
  assert property (@(posedge clk) !rst_n || stage_place_ok);

  queue_place_a :
  assert property (@(posedge clk) !rst_n || queue_place_ok);

  order_a :
  assert property (@(posedge clk) !rst_n || order_ok);

  tracked_wait_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || 32'(wait_q) < OFFSET);

  // Lemma for the induction: the dispatcher's registered figures are those of CFG
  localparam lsd_timing_t TIMING = timing_of(NT, lsd_mod_e'(MODULATION), K, NUM_CORES);
  localparam logic [TIME_W-1:0] NT_WIDE = TIME_W'(NT);

  logic figures_ok;

  assign figures_ok = (dut.sched_q.ii_left == TIME_W'(TIMING.ii) - 9'd1) &&
      (dut.sched_q.beat_left == TIME_W'(TIMING.l) - 9'd1) &&
      (dut.sched_q.slot_left == NT_WIDE + 9'd17 + TIME_W'(2 * TIMING.p)) &&
      (dut.sched_q.root_left == NT_WIDE + 9'd5 + TIME_W'((32'(TIMING.s1) + 1) / 2)) &&
      (dut.sched_q.beat_slack == TIME_W'(TIMING.l) - NT_WIDE) &&
      (dut.sched_q.collect_wait == TIME_W'(TIMING.l) - NT_WIDE - 9'd10) &&
      (dut.limit_q.slot == NT_WIDE + 9'd19) && (dut.limit_q.buffer == NT_WIDE + 9'd6) &&
      (dut.limit_q.core == NT_WIDE + 9'd6);

  figures_a :
  assert property (@(posedge clk) !rst_n || !shown_q || figures_ok);

endmodule

// Dispatcher of the vector path
//
// A vector beat is accepted when its bank is ready and the acceptance rule holds against the
// vectors before it. We keep, for each rule, down-counters of advance cycles that reach zero when
// an earlier vector stops blocking, so tready is a compare of counters against the figures of the
// next vector's configuration. Those figures are looked up a cycle early from the configuration the
// bank control will show next, which keeps the schedule table off the tready path. The accepted vector reads its channel entry, goes through the
// rotation to its core, and waits in the collection queue until its list is taken from the core's
// candidate store into the back end.
module lsd_dispatch
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned STORE_DEPTH = 1024,
    localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [DISPATCH_LEAVES-1:0] advance,
    input logic flush,

    // Vector stream
    input  logic                  s_axis_vec_tvalid,
    output logic                  s_axis_vec_tready,
    // Samples from 24 Nr up are ignored, so the top bits of a beat are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ AXIS_IN_W-1:0] s_axis_vec_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [VEC_USER_W-1:0] s_axis_vec_tuser,
    input  logic                  s_axis_vec_tlast,

    // Bank control
    input  logic     vec_bank_ok,
    input  logic     vec_bank,
    input  lsd_cfg_t vec_cfg,
    input  lsd_cfg_t vec_cfg_next,
    output logic     vec_accept,
    output logic     vec_first,
    output logic     vec_last,
    output logic     vec_bank_release,
    output logic     vec_release_bank,
    output logic     err_unloaded,

    // Slot parity for the cores
    output logic phase,

    // Store read
    output logic                        store_rd_valid,
    output logic                        store_rd_bank,
    output logic            [SUB_W-1:0] store_rd_subcarrier,
    input  lsd_chan_entry_t             store_entry,
    input  logic                        store_loaded,

    // Rotation
    output logic                                       rot_in_valid,
    output logic     [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh,
    output logic     [ NUM_R-1:0][            R_W-1:0] rot_in_r,
    output lsd_iq_t  [MAX_NR-1:0]                      rot_in_y,
    output logic     [       2:0]                      rot_in_nt,
    output logic     [       2:0]                      rot_in_nr,
    output lsd_mod_e                                   rot_in_modulation,
    output logic     [       3:0]                      rot_in_k,
    input  logic                                       rot_out_valid,
    input  lsd_ctx_t                                   rot_out_ctx,

    // Context bus and candidate stores of the cores
    output logic           [NUM_CORES-1:0]                         core_ctx_valid,
    output logic                                                   core_ctx_slot,
    output lsd_ctx_t                                               core_ctx,
    input  lsd_cand_list_t [NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list,

    // Back end input register
    output logic           be_valid,
    output lsd_cand_list_t be_list,
    output lsd_side_t      be_side
);

  localparam int unsigned TIME_W = 9;
  localparam int unsigned NUM_STAGES = 3;
  localparam int unsigned SLOT_HISTORY = 4 * NUM_CORES;
  localparam int unsigned CORE_HISTORY = NUM_CORES;
  // The model schedule keeps at most 38 vectors waiting with eight cores (1x1 jobs at II = 1)
  // and 6 with one core, so this depth leaves a small margin and the checker catches overflow
  localparam int unsigned QUEUE_DEPTH = 4 * NUM_CORES + 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NUM_SCHED = 256;
  // The slot waits for its own parity, so condition 2 holds once a + Nt + 18 >= end - 1.
  // Conditions 3 and 4 compare t = a + Nt + 6.
  localparam int unsigned SLOT_MARGIN = 19;
  localparam int unsigned BUFFER_MARGIN = 6;
  localparam int unsigned CORE_MARGIN = 6;

  // Per-configuration counts, in advance cycles after the acceptance cycle
  typedef struct packed {
    logic [TIME_W-1:0] ii_left;       // II - 1
    logic [TIME_W-1:0] beat_left;     // L - 1
    logic [TIME_W-1:0] slot_left;     // Nt + 17 + 2P, plus the phase wait
    logic [TIME_W-1:0] root_left;     // Nt + 5 + ceil(S1 / 2)
    logic [TIME_W-1:0] beat_slack;    // L - Nt
    logic [TIME_W-1:0] collect_wait;  // L - Nt - 10
  } sched_t;

  typedef sched_t [NUM_SCHED-1:0] sched_table_t;

  // Bounds of rules 2 to 4, which follow from Nt alone
  typedef struct packed {
    logic [TIME_W-1:0] slot;
    logic [TIME_W-1:0] buffer;
    logic [TIME_W-1:0] core;
  } limit_t;

  typedef struct packed {
    logic                 last;
    logic                 bank;
    logic [SUB_W-1:0]     subcarrier;
    lsd_cfg_t             cfg;
    lsd_iq_t [MAX_NR-1:0] y;
    logic [CORE_W-1:0]    core;
    logic                 slot;
    logic [TIME_W-1:0]    collect;
  } stage_t;

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic              slot;
    logic [TIME_W-1:0] collect;
    lsd_side_t         side;
  } queue_entry_t;

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic              slot;
  } ctx_tag_t;

  function automatic int unsigned clamp_k(input int unsigned k);
    if (k < MIN_K) return MIN_K;
    if (k > MAX_K) return MAX_K;
    return k;
  endfunction

  function automatic sched_table_t build_sched();
    sched_table_t table_value;
    lsd_timing_t  timing;
    for (int unsigned nt = 1; nt <= MAX_NT; nt++) begin
      for (int unsigned modulation = 0; modulation < 4; modulation++) begin
        for (int unsigned k = 0; k < 16; k++) begin
          timing = timing_of(nt, lsd_mod_e'(modulation), clamp_k(k), NUM_CORES);
          table_value[(nt-1)*64+modulation*16+k] = '{
              ii_left: TIME_W'(timing.ii - 1),
              beat_left: TIME_W'(timing.l - 1),
              slot_left: TIME_W'(nt + 17 + 2 * timing.p),
              root_left: TIME_W'(nt + 5 + (int'(timing.s1) + 1) / 2),
              beat_slack: TIME_W'(int'(timing.l) - nt),
              collect_wait: TIME_W'(int'(timing.l) - nt - 10)
          };
        end
      end
    end
    return table_value;
  endfunction

  localparam sched_table_t SCHED = build_sched();

  // Nt of 4 wraps to index 3
  function automatic sched_t sched_of(input logic [1:0] nt, input lsd_mod_e modulation,
                                      input logic [3:0] k);
    return SCHED[{nt-2'd1, modulation, k}];
  endfunction

  function automatic limit_t limit_of(input logic [2:0] nt);
    limit_t limit;
    limit.slot   = TIME_W'(nt) + TIME_W'(SLOT_MARGIN);
    limit.buffer = TIME_W'(nt) + TIME_W'(BUFFER_MARGIN);
    limit.core   = TIME_W'(nt) + TIME_W'(CORE_MARGIN);
    return limit;
  endfunction

  // Latency must fit the down-counters and the collection time
  if (calc_l(MAX_NT, MOD_QAM256, MAX_K) >= (1 << TIME_W)) begin : g_time_check
    $error("TIME_W too small for the largest latency");
  end

  // Acceptance
  sched_t sched;
  sched_t sched_q;
  limit_t limit_q;
  logic next_nt_odd;
  logic rule_ok;
  logic out_of_reset_q;
  logic ready;
  logic accept;
  logic join_phase_wait;

  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] ii_left_q;
  logic [TIME_W-1:0] beat_left_q;
  logic [SLOT_HISTORY-1:0][TIME_W-1:0] slot_left_q;
  logic [CORE_HISTORY-1:0][TIME_W-1:0] root_left_q;
  logic [CORE_W-1:0] core_q;
  logic slot_q;
  logic first_q;

  // Delay line
  logic [NUM_STAGES-1:0] stage_valid_q;
  stage_t [NUM_STAGES-1:0] stage_q;
  stage_t accept_stage;
  stage_t read_stage;
  lsd_side_t side;

  // Context tags across the rotation
  ctx_tag_t [1:0] tag_q;
  logic tag_wr_q;
  logic tag_rd_q;
  ctx_tag_t out_tag;

  logic [NUM_CORES-1:0] ctx_valid_q;
  logic ctx_slot_q;
  lsd_ctx_t ctx_q;

  // Collection queue
  queue_entry_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_rd_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  queue_entry_t head;
  lsd_cand_list_t head_list;
  logic push;
  logic pop;

  logic be_valid_q;
  lsd_cand_list_t be_list_q;
  lsd_side_t be_side_q;

  logic release_q;
  logic release_bank_q;
  logic err_unloaded_q;

  function automatic logic [TIME_W-1:0] count_down(input logic [TIME_W-1:0] value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  function automatic logic [QUEUE_PTR_W-1:0] queue_next(input logic [QUEUE_PTR_W-1:0] pointer);
    return (pointer == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Figures of the next vector's configuration
  // The bank control gives the configuration of the following cycle, so these registers always
  // hold the figures of vec_cfg. They load in every cycle, frozen or not, as vec_cfg does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q <= sched_of(CFG_RESET.nt[1:0], CFG_RESET.modulation, CFG_RESET.k);
      limit_q <= limit_of(CFG_RESET.nt);
    end else begin
      sched_q <= sched_of(vec_cfg_next.nt[1:0], vec_cfg_next.modulation, vec_cfg_next.k);
      limit_q <= limit_of(vec_cfg_next.nt);
    end
  end

  assign next_nt_odd = vec_cfg.nt[0];

  // Fields of the next configuration that set no figure
  logic unused_cfg_next;
  assign unused_cfg_next = ^{vec_cfg_next.llr_clip, vec_cfg_next.llr_shift, vec_cfg_next.nr};
  assign sched = sched_q;

  // Rules 1 to 5 of the acceptance, against the previous vector, the previous two of the same slot
  // and the previous one of the same core
  assign rule_ok = (ii_left_q == '0) &&
      (slot_left_q[2*NUM_CORES-1] <= limit_q.slot) &&
      (slot_left_q[4*NUM_CORES-1] <= limit_q.buffer) &&
      (root_left_q[NUM_CORES-1] <= limit_q.core) &&
      (beat_left_q <= sched.beat_slack);

  // No vector is taken in the first cycle after the release, whatever the bank shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign ready = advance[DISPATCH_LEAF_ACCEPT] && vec_bank_ok && !flush && rule_ok;
  assign accept = out_of_reset_q && ready && s_axis_vec_tvalid;

  assign s_axis_vec_tready = out_of_reset_q && (flush || ready);
  assign vec_accept = accept;
  assign vec_first = accept && first_q;
  assign vec_last = accept && s_axis_vec_tlast;

  // The slot starts on its own parity, one cycle late when t + 12 has the other one
  assign join_phase_wait = time_q[0] ^ next_nt_odd ^ slot_q;

  // Advance cycle count, its parity is the slot phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else if (advance[DISPATCH_LEAF_ACCEPT]) begin
      time_q <= time_q + 1'b1;
    end
  end

  assign phase = time_q[0];

  // Down-counters of the acceptance rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ii_left_q   <= '0;
      beat_left_q <= '0;
      slot_left_q <= '0;
      root_left_q <= '0;
    end else if (flush) begin
      ii_left_q   <= '0;
      beat_left_q <= '0;
      slot_left_q <= '0;
      root_left_q <= '0;
    end else if (advance[DISPATCH_LEAF_ACCEPT]) begin
      if (accept) begin
        ii_left_q <= sched.ii_left;
        beat_left_q <= sched.beat_left;
        slot_left_q[0] <= sched.slot_left + TIME_W'(join_phase_wait);
        root_left_q[0] <= sched.root_left;
        for (int i = 1; i < SLOT_HISTORY; i++) begin
          slot_left_q[i] <= count_down(slot_left_q[i-1]);
        end
        for (int i = 1; i < CORE_HISTORY; i++) begin
          root_left_q[i] <= count_down(root_left_q[i-1]);
        end
      end else begin
        ii_left_q   <= count_down(ii_left_q);
        beat_left_q <= count_down(beat_left_q);
        for (int i = 0; i < SLOT_HISTORY; i++) begin
          slot_left_q[i] <= count_down(slot_left_q[i]);
        end
        for (int i = 0; i < CORE_HISTORY; i++) begin
          root_left_q[i] <= count_down(root_left_q[i]);
        end
      end
    end
  end

  // Vector number as core and slot, and the first vector of a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_q  <= '0;
      slot_q  <= 1'b0;
      first_q <= 1'b1;
    end else if (flush) begin
      core_q  <= '0;
      slot_q  <= 1'b0;
      first_q <= 1'b1;
    end else if (accept) begin
      first_q <= s_axis_vec_tlast;
      if (core_q == CORE_W'(NUM_CORES - 1)) begin
        core_q <= '0;
        slot_q <= !slot_q;
      end else begin
        core_q <= core_q + 1'b1;
      end
    end
  end

  // Delay line from acceptance (a + 1) to the rotation input (a + 3)
  always_comb begin
    accept_stage.last = s_axis_vec_tlast;
    accept_stage.bank = vec_bank;
    accept_stage.subcarrier = s_axis_vec_tuser;
    accept_stage.cfg = vec_cfg;
    accept_stage.y = s_axis_vec_tdata[MAX_NR*$bits(lsd_iq_t)-1:0];
    accept_stage.core = core_q;
    accept_stage.slot = slot_q;
    accept_stage.collect = time_q + sched.collect_wait;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (flush) begin
      stage_valid_q <= '0;
    end else if (advance[DISPATCH_LEAF_ACCEPT]) begin
      stage_valid_q <= {stage_valid_q[NUM_STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (advance[DISPATCH_LEAF_ACCEPT]) begin
      if (accept) begin
        stage_q[0] <= accept_stage;
      end
      for (int i = 1; i < NUM_STAGES; i++) begin
        if (stage_valid_q[i-1]) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end
  end

  // Store read request
  assign store_rd_valid = stage_valid_q[0];
  assign store_rd_bank = stage_q[0].bank;
  assign store_rd_subcarrier = stage_q[0].subcarrier;

  // Rotation input, with the entry from the store output register
  assign read_stage = stage_q[NUM_STAGES-1];
  assign rot_in_valid = stage_valid_q[NUM_STAGES-1];
  // An entry that was never loaded holds whatever the RAM powered up with, which breaks the
  // search's range bounds. We search a zero channel instead, and the back end zeroes the LLRs.
  assign rot_in_qh = store_loaded ? store_entry.qh : '0;
  assign rot_in_r = store_loaded ? store_entry.r : '0;
  assign rot_in_y = read_stage.y;
  assign rot_in_nt = read_stage.cfg.nt;
  assign rot_in_nr = read_stage.cfg.nr;
  assign rot_in_modulation = read_stage.cfg.modulation;
  assign rot_in_k = read_stage.cfg.k;

  // Side data, complete once the entry is read
  always_comb begin
    side.last = read_stage.last;
    side.error = !store_loaded;
    side.subcarrier = read_stage.subcarrier;
    side.llr_clip = read_stage.cfg.llr_clip;
    side.llr_shift = read_stage.cfg.llr_shift;
    side.modulation = read_stage.cfg.modulation;
    side.nt = read_stage.cfg.nt;
    side.beta = store_entry.beta;
    side.inv_nv = store_entry.inv_nv;
    side.perm = store_entry.perm;
  end

  // Bank release and unloaded error, one pulse per vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      err_unloaded_q <= 1'b0;
    end else begin
      release_q <= advance[DISPATCH_LEAF_ACCEPT] && !flush && rot_in_valid && read_stage.last;
      err_unloaded_q <= advance[DISPATCH_LEAF_ACCEPT] && !flush && rot_in_valid && !store_loaded;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[DISPATCH_LEAF_ACCEPT] && rot_in_valid) begin
      release_bank_q <= read_stage.bank;
    end
  end

  assign vec_bank_release = release_q;
  assign vec_release_bank = release_bank_q;
  assign err_unloaded = err_unloaded_q;

  // Core and slot tags of the vectors in the rotation, at most two at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_q <= 1'b0;
      tag_rd_q <= 1'b0;
    end else if (flush) begin
      tag_wr_q <= 1'b0;
      tag_rd_q <= 1'b0;
    end else if (advance[DISPATCH_LEAF_ACCEPT]) begin
      if (rot_in_valid) begin
        tag_wr_q <= !tag_wr_q;
      end
      if (rot_out_valid) begin
        tag_rd_q <= !tag_rd_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[DISPATCH_LEAF_ACCEPT] && rot_in_valid) begin
      tag_q[tag_wr_q] <= '{core: read_stage.core, slot: read_stage.slot};
    end
  end

  assign out_tag = tag_q[tag_rd_q];

  // Context bus register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
    end else if (flush) begin
      ctx_valid_q <= '0;
    end else if (advance[DISPATCH_LEAF_ACCEPT]) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        ctx_valid_q[c] <= rot_out_valid && (out_tag.core == CORE_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[DISPATCH_LEAF_ACCEPT] && rot_out_valid) begin
      ctx_slot_q <= out_tag.slot;
      ctx_q <= rot_out_ctx;
    end
  end

  assign core_ctx_valid = ctx_valid_q;
  assign core_ctx_slot = ctx_slot_q;
  assign core_ctx = ctx_q;

  // Collection queue, in acceptance order, which is also collection order
  assign push = advance[DISPATCH_LEAF_QUEUE] && !flush && rot_in_valid;
  // The head is read with one compare per entry, so a depth that is not a power of two is never
  // read past its end. The read pointer wraps at QUEUE_DEPTH - 1 and never gets there anyway.
  always_comb begin
    head = '0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_rd_q == QUEUE_PTR_W'(entry)) begin
        head = queue_q[entry];
      end
    end
  end
  assign pop = advance[DISPATCH_LEAF_QUEUE] && !flush && (queue_count_q != '0) && (head.collect == time_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (push) begin
        queue_wr_q <= queue_next(queue_wr_q);
      end
      if (pop) begin
        queue_rd_q <= queue_next(queue_rd_q);
      end
      if (push && !pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (pop && !push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[queue_wr_q] <= '{
          core: read_stage.core,
          slot: read_stage.slot,
          collect: read_stage.collect,
          side: side
      };
    end
  end

  // Candidate mux into the back end input register
  // One compare per core, so that a single core is never read past its end
  always_comb begin
    head_list = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (head.core == CORE_W'(c)) begin
        head_list = cand_list[c][head.slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_valid_q <= 1'b0;
    end else if (flush) begin
      be_valid_q <= 1'b0;
    end else if (advance[DISPATCH_LEAF_QUEUE]) begin
      be_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      be_list_q <= head_list;
      be_side_q <= head.side;
    end
  end

  assign be_valid = be_valid_q;
  assign be_list  = be_list_q;
  assign be_side  = be_side_q;

endmodule

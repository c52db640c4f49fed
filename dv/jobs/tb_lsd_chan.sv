// Channel interface and bank control unit test, with the register file and the QR unit or a
// stand-in for it
`timescale 1ns / 1ps

module tb_lsd_chan
  import lsd_pkg::*;
#(
    parameter bit REAL_QR = 1'b0
);

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam realtime SETTLE = 0.3ns;
  localparam int unsigned DONE_DELAY = 40;
  localparam int unsigned RELEASE_DELAY = 4;
  localparam int unsigned IDLE_TIMEOUT = 20000;

  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_BANK0_JOB = 12'h010;
  localparam logic [11:0] ADDR_CHAN_JOBS = 12'h018;
  localparam logic [11:0] ADDR_ERR_SHORT = 12'h030;
  localparam logic [11:0] ADDR_ERR_INDEX = 12'h034;
  localparam logic [11:0] ADDR_CFG0 = 12'h100;

  // Clock and reset
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // APB
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  lsd_apb_bfm #(
      .SETTLE(SETTLE)
  ) u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Units
  lsd_cfg_t [NUM_CFG-1:0] cfg_table;
  logic flush;
  logic s_axis_chan_tvalid;
  logic s_axis_chan_tready;
  logic [AXIS_IN_W-1:0] s_axis_chan_tdata;
  logic [CHAN_USER_W-1:0] s_axis_chan_tuser;
  logic s_axis_chan_tlast;
  logic chan_bank_free;
  logic chan_bank;
  logic chan_busy;
  logic chan_job_start;
  lsd_cfg_t chan_job_cfg;
  logic chan_job_end;
  logic chan_job_done;
  logic qr_in_valid;
  logic qr_in_ready;
  lsd_qr_in_t qr_in;
  logic qr_done_valid;
  logic qr_done_bank;
  logic qr_hold;
  logic [1:0] bank_clear;
  logic err_short;
  logic err_index;
  logic vec_accept;
  logic vec_first;
  logic vec_last;
  logic vec_bank_ok;
  logic vec_bank;
  lsd_cfg_t vec_cfg;
  lsd_cfg_t vec_cfg_next;
  logic vec_bank_release;
  logic vec_release_bank;
  lsd_bank_state_e [1:0] bank_state;
  logic [1:0][15:0] bank_job;
  logic irq;

  lsd_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .cfg_table    (cfg_table),
      .flush        (flush),
      .bank_state   (bank_state),
      .bank_job     (bank_job),
      .busy         (chan_busy),
      .flushed      (1'b0),
      .chan_job_done(chan_job_done),
      .vec_job_done (1'b0),
      .beat_taken   (1'b0),
      .err_short    (err_short),
      .err_index    (err_index),
      .err_dup      (1'b0),
      .err_unloaded (1'b0),
      .irq          (irq)
  );

  lsd_chan_if u_chan_if (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_table         (cfg_table),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(s_axis_chan_tready),
      .s_axis_chan_tdata (s_axis_chan_tdata),
      .s_axis_chan_tuser (s_axis_chan_tuser),
      .s_axis_chan_tlast (s_axis_chan_tlast),
      .chan_bank_free    (chan_bank_free),
      .chan_bank         (chan_bank),
      .chan_job_start    (chan_job_start),
      .chan_job_cfg      (chan_job_cfg),
      .chan_job_end      (chan_job_end),
      .qr_in_valid       (qr_in_valid),
      .qr_in_ready       (qr_in_ready),
      .qr_in             (qr_in),
      .err_short         (err_short),
      .err_index         (err_index)
  );

  lsd_bank_ctrl u_bank_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .chan_job_start  (chan_job_start),
      .chan_job_cfg    (chan_job_cfg),
      .chan_job_end    (chan_job_end),
      .chan_bank_free  (chan_bank_free),
      .chan_bank       (chan_bank),
      .chan_busy       (chan_busy),
      .qr_done_valid   (qr_done_valid),
      .qr_done_bank    (qr_done_bank),
      .bank_clear      (bank_clear),
      .chan_job_done   (chan_job_done),
      .vec_accept      (vec_accept),
      .vec_first       (vec_first),
      .vec_last        (vec_last),
      .vec_bank_ok     (vec_bank_ok),
      .vec_bank        (vec_bank),
      .vec_cfg         (vec_cfg),
      .vec_cfg_next    (vec_cfg_next),
      .vec_bank_release(vec_bank_release),
      .vec_release_bank(vec_release_bank),
      .bank_state      (bank_state),
      .bank_job        (bank_job)
  );

  // The stand-in adds random back-pressure. The QR unit itself gives the READY time.
  if (REAL_QR) begin : g_qr
    // The store writes are checked by the QR unit's own tests
    /* verilator lint_off UNUSEDSIGNAL */
    logic          qr_wr_valid;
    lsd_store_wr_t qr_wr;
    /* verilator lint_on UNUSEDSIGNAL */

    lsd_qr u_qr (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .qr_in_valid  (qr_in_valid),
        .qr_in_ready  (qr_in_ready),
        .qr_in        (qr_in),
        .qr_wr_valid  (qr_wr_valid),
        .qr_wr        (qr_wr),
        .qr_done_valid(qr_done_valid),
        .qr_done_bank (qr_done_bank)
    );
  end else begin : g_standin
    tb_qr_standin #(
        .DONE_DELAY(DONE_DELAY)
    ) u_qr (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .hold         (qr_hold),
        .qr_in_valid  (qr_in_valid),
        .qr_in_ready  (qr_in_ready),
        .qr_in        (qr_in),
        .qr_done_valid(qr_done_valid),
        .qr_done_bank (qr_done_bank)
    );
  end

  // Items taken by the QR side, and markers not yet returned
  typedef struct {
    lsd_qr_in_t  item;
    int unsigned cycle;
  } received_t;

  received_t received[$];
  int unsigned markers_out = 0;

  initial begin
    forever begin
      @(negedge clk);
      #(SETTLE);
      if (!rst_n || flush) begin
        markers_out = 0;
      end else begin
        if (qr_in_valid && qr_in_ready) begin
          received.push_back('{item: qr_in, cycle: cycle});
          if (qr_in.marker) markers_out++;
        end
        if (qr_done_valid) markers_out--;
      end
    end
  end

  // Checks
  int unsigned failures = 0;
  int unsigned checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL %0t cycle %0d: %s", $realtime, cycle, message);
    end
  endtask

  // The configuration announced for the next cycle is the one shown then
  lsd_cfg_t cfg_next_q;
  bit running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      if (running_q) begin
        check(vec_cfg == cfg_next_q, $sformatf("vec_cfg %h, announced %h", vec_cfg, cfg_next_q));
      end
      cfg_next_q <= vec_cfg_next;
      running_q  <= 1'b1;
    end
  end

  // Expected results
  lsd_qr_in_t expected_items[$];
  int unsigned expected_err_short = 0;
  int unsigned expected_err_index = 0;
  int unsigned expected_chan_jobs = 0;
  int unsigned expected_clears[2] = '{0, 0};
  lsd_cfg_t tb_cfg[NUM_CFG];
  int unsigned next_job = 0;

  // Channel source
  typedef struct {
    logic [AXIS_IN_W-1:0]   data;
    logic [CHAN_USER_W-1:0] user;
    logic                   last;
    int unsigned            gap;
    bit                     first;
    bit                     completes;
    int unsigned            job;
  } beat_t;

  beat_t source_queue[$];
  beat_t current_beat;
  bit presenting = 1'b0;
  int unsigned first_present_edge[int unsigned];
  int unsigned first_accept_edge[int unsigned];
  int unsigned discarded = 0;
  int unsigned stall_cycles = 0;

  initial begin
    logic [AXIS_IN_W+CHAN_USER_W:0] saved;
    logic ready_before, ready_perturbed, ready_after;
    bit loading_pending;
    int unsigned loading_job;

    loading_pending = 1'b0;
    loading_job = 0;
    s_axis_chan_tvalid = 1'b0;
    s_axis_chan_tdata = '0;
    s_axis_chan_tuser = '0;
    s_axis_chan_tlast = 1'b0;
    forever begin
      @(negedge clk);
      if (!presenting && source_queue.size() != 0) begin
        if (source_queue[0].gap != 0) begin
          source_queue[0].gap--;
        end else begin
          current_beat = source_queue.pop_front();
          presenting   = 1'b1;
          if (current_beat.first) first_present_edge[current_beat.job] = cycle + 1;
        end
      end
      s_axis_chan_tvalid = presenting;
      if (presenting) begin
        s_axis_chan_tdata = current_beat.data;
        s_axis_chan_tuser = current_beat.user;
        s_axis_chan_tlast = current_beat.last;
      end else begin
        s_axis_chan_tdata = {$urandom, $urandom, $urandom, $urandom};
        s_axis_chan_tuser = CHAN_USER_W'($urandom);
        s_axis_chan_tlast = 1'($urandom);
      end

      // tready must not move when only the beat's contents change
      #(SETTLE);
      ready_before = s_axis_chan_tready;

      // The bank of a job that started in the last cycle is LOADING and its flags are cleared
      if (loading_pending) begin
        check(
            bank_state[loading_job%2] == BANK_LOADING && bank_job[loading_job%2] == 16'(loading_job)
              && bank_clear == 2'(1 << (loading_job % 2)),
            $sformatf("bank of job %0d not LOADING with a clear pulse", loading_job));
        loading_pending = 1'b0;
      end

      saved = {s_axis_chan_tdata, s_axis_chan_tuser, s_axis_chan_tlast};
      s_axis_chan_tdata = {$urandom, $urandom, $urandom, $urandom};
      s_axis_chan_tuser = CHAN_USER_W'($urandom);
      s_axis_chan_tlast = ~s_axis_chan_tlast;
      #(SETTLE);
      ready_perturbed = s_axis_chan_tready;
      {s_axis_chan_tdata, s_axis_chan_tuser, s_axis_chan_tlast} = saved;
      #(SETTLE);
      ready_after = s_axis_chan_tready;
      check(ready_before == ready_perturbed && ready_perturbed == ready_after,
            "tready follows the beat contents");
      if (REAL_QR && rst_n && !flush) check_ready(ready_after);

      if (presenting && ready_after) begin
        presenting   = 1'b0;
        stall_cycles = 0;
        if (flush) begin
          discarded++;
        end else begin
          if (current_beat.completes) predict_take(cycle, 1'b0, current_beat.job);
          if (current_beat.last) predict_take(cycle, 1'b1, current_beat.job);
          job_open = !current_beat.last;
          if (current_beat.last) jobs_ended++;
          if (current_beat.first) begin
            first_accept_edge[current_beat.job] = cycle + 1;
            expected_clears[current_beat.job%2]++;
            loading_pending = 1'b1;
            loading_job = current_beat.job;
          end
        end
      end else if (presenting) begin
        stall_cycles++;
      end
    end
  end

  // Vector driver, a stand-in for the dispatcher
  typedef struct {
    int unsigned job;
    int unsigned count;
    int unsigned delay;
    lsd_cfg_t    cfg;
  } vec_job_t;

  typedef struct {
    logic        bank;
    int unsigned job;
    int unsigned due;
  } release_t;

  vec_job_t vec_queue[$];
  release_t release_queue[$];
  bit vec_busy = 1'b0;
  int unsigned release_edge[int unsigned];

  initial begin
    vec_accept = 1'b0;
    vec_first  = 1'b0;
    vec_last   = 1'b0;
    forever begin
      vec_job_t job;
      @(negedge clk);
      if (vec_queue.size() == 0) continue;
      vec_busy = 1'b1;
      job = vec_queue.pop_front();
      repeat (job.delay) @(negedge clk);
      for (int unsigned vector = 0; vector < job.count; vector++) begin
        forever begin
          #(SETTLE);
          if (vec_bank_ok) break;
          @(negedge clk);
        end
        check(vec_bank == 1'(job.job % 2), $sformatf("vector job %0d on bank %0d", job.job, vec_bank
              ));
        check(vec_cfg == job.cfg, $sformatf(
              "vector job %0d configuration %h, expected %h", job.job, vec_cfg, job.cfg));
        check(bank_job[vec_bank] == 16'(job.job), "vector job owner");
        vec_accept = 1'b1;
        vec_first  = vector == 0;
        vec_last   = vector == job.count - 1;
        @(negedge clk);
        vec_accept = 1'b0;
        vec_first  = 1'b0;
        vec_last   = 1'b0;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      release_queue.push_back('{bank: 1'(job.job % 2), job: job.job, due: cycle + RELEASE_DELAY
                              });
      vec_busy = 1'b0;
    end
  end

  initial begin
    vec_bank_release = 1'b0;
    vec_release_bank = 1'b0;
    forever begin
      @(negedge clk);
      vec_bank_release = 1'b0;
      if (release_queue.size() != 0 && release_queue[0].due <= cycle) begin
        vec_bank_release = 1'b1;
        vec_release_bank = release_queue[0].bank;
        release_edge[release_queue[0].job] = cycle + 1;
        void'(release_queue.pop_front());
      end
    end
  end

  // A bank turns READY in the cycle after the QR unit returns its marker
  int unsigned clear_pulses[2] = '{0, 0};

  initial begin
    logic done_seen;
    logic done_bank;
    done_seen = 1'b0;
    done_bank = 1'b0;
    forever begin
      @(negedge clk);
      #(SETTLE);
      if (done_seen && !flush) begin
        check(bank_state[done_bank] == BANK_READY, $sformatf(
              "bank %0d not READY after its marker", done_bank));
      end
      done_seen = qr_done_valid && !flush;
      done_bank = qr_done_bank;
      if (rst_n && bank_clear[0]) clear_pulses[0]++;
      if (rst_n && bank_clear[1]) clear_pulses[1]++;
    end
  end

  // READY time of the interface document. An item (a complete matrix or the end-of-job marker)
  // whose last beat is taken in cycle r goes to the QR unit in the first slot cycle from r + 2, and
  // at least a slot after the item before it. The bank turns READY 90 cycles after its marker goes.
  localparam int unsigned SLOT_CYCLES = 16;
  localparam int unsigned TAKE_AFTER_BEAT = 2;
  localparam int unsigned READY_AFTER_MARKER = 90;

  int unsigned expected_take[$];
  int unsigned expected_ready[int unsigned];
  int unsigned last_take = 0;
  bit last_take_known = 1'b0;
  int unsigned closed_until = 0;
  bit job_open = 1'b0;
  int unsigned jobs_ended = 0;
  int unsigned take_checks = 0;
  int unsigned ready_checks = 0;

  function automatic void predict_take(input int unsigned beat_cycle, input bit marker,
                                       input int unsigned job);
    int unsigned take;
    if (!REAL_QR) return;
    take = (beat_cycle + TAKE_AFTER_BEAT + SLOT_CYCLES - 1) / SLOT_CYCLES * SLOT_CYCLES;
    if (last_take_known && take < last_take + SLOT_CYCLES) take = last_take + SLOT_CYCLES;

    // tready stays low until a matrix moves on to the QR unit's input, or until the marker goes
    closed_until = beat_cycle + 1;
    if (last_take_known && last_take > closed_until) closed_until = last_take;
    if (marker) closed_until = take;

    last_take = take;
    last_take_known = 1'b1;
    expected_take.push_back(take);
    if (marker) expected_ready[job] = take + READY_AFTER_MARKER;
  endfunction

  // Between jobs tready follows the FREE state of the next job's bank
  task automatic check_ready(input logic ready);
    logic expected;
    if (cycle == 0) expected = 1'b0;
    else if (last_take_known && cycle <= closed_until) expected = 1'b0;
    else if (job_open) expected = 1'b1;
    else expected = bank_state[jobs_ended%2] == BANK_FREE;
    check(ready == expected, $sformatf(
          "tready %0b in cycle %0d, expected %0b", ready, cycle, expected));
  endtask

  // Only the QR unit itself keeps the slot schedule
  if (REAL_QR) begin : g_ready_check
    initial begin
      lsd_bank_state_e state_before[2];
      state_before = '{BANK_FREE, BANK_FREE};
      forever begin
        @(negedge clk);
        #(SETTLE);
        if (!rst_n || flush) begin
          expected_take.delete();
          expected_ready.delete();
          last_take_known = 1'b0;
          job_open = 1'b0;
          jobs_ended = 0;
        end else begin
          if (qr_in_valid && qr_in_ready) begin
            check(expected_take.size() != 0 && expected_take[0] == cycle, $sformatf(
                  "QR unit took an item in cycle %0d, expected %0d",
                  cycle,
                  (expected_take.size() != 0) ? expected_take[0] : 0
                  ));
            if (expected_take.size() != 0) void'(expected_take.pop_front());
            take_checks++;
          end
          for (int bank = 0; bank < 2; bank++) begin
            if (bank_state[bank] == BANK_READY && state_before[bank] == BANK_LOADING) begin
              int unsigned job;
              job = bank_job[bank];
              check(expected_ready.exists(job) && expected_ready[job] == cycle, $sformatf(
                    "bank of job %0d READY in cycle %0d, expected %0d",
                    job,
                    cycle,
                    expected_ready.exists(
                        job
                    ) ? expected_ready[job] : 0
                    ));
              expected_ready.delete(job);
              ready_checks++;
            end
          end
        end
        state_before = '{bank_state[0], bank_state[1]};
      end
    end
  end

  // Framing model of the interface document, applied to a job's beats
  function automatic void model_job(ref beat_t beats[$], input lsd_cfg_t cfg,
                                    input int unsigned job);
    lsd_qr_in_t item;
    int unsigned held = 0;
    logic [SUB_W-1:0] subcarrier = '0;
    logic [NV_W-1:0] noise = '0;
    logic [MAX_NR-1:0][AXIS_IN_W-1:0] rows;

    foreach (beats[index]) begin
      logic [SUB_W-1:0] beat_sub;
      beat_sub = beats[index].user[SUB_W-1:0];
      if (held != 0 && beat_sub != subcarrier) begin
        expected_err_index++;
        held = 0;
      end
      if (held == 0) begin
        subcarrier = beat_sub;
        noise = beats[index].data[111:96];
      end
      rows[held] = beats[index].data;
      held++;
      if (held == cfg.nr) begin
        item = '0;
        item.bank = 1'(job % 2);
        item.subcarrier = subcarrier;
        item.modulation = cfg.modulation;
        item.nr = cfg.nr;
        item.nt = cfg.nt;
        item.nv = noise;
        for (int unsigned row = 0; row < cfg.nr; row++) begin
          for (int unsigned column = 0; column < cfg.nt; column++) begin
            item.h[row][column] = rows[row][24*column+:24];
          end
        end
        expected_items.push_back(item);
        beats[index].completes = 1'b1;
        held = 0;
      end
      if (beats[index].last) begin
        if (held != 0) expected_err_short++;
        item = '0;
        item.marker = 1'b1;
        item.bank = 1'(job % 2);
        expected_items.push_back(item);
      end
    end
  endfunction

  // A job from a list of (subcarrier, rows) groups, its last row with tlast
  typedef struct {
    logic [SUB_W-1:0] subcarrier;
    int unsigned      rows;
  } group_t;

  function automatic void queue_job(input int unsigned cfg_index, input group_t groups[$],
                                    input int unsigned max_gap, input int unsigned vectors,
                                    input int unsigned vec_delay);
    beat_t beats[$];
    int unsigned job;
    job = next_job++;
    foreach (groups[group]) begin
      for (int unsigned row = 0; row < groups[group].rows; row++) begin
        beat_t beat;
        beat.data = {$urandom, $urandom, $urandom, $urandom};
        beat.user = {4'(cfg_index), groups[group].subcarrier};
        beat.first = beats.size() == 0;
        beat.completes = 1'b0;
        beat.last = (group == groups.size() - 1) && (row == groups[group].rows - 1);
        beat.gap = $urandom_range(0, max_gap);
        beat.job = job;
        // Only the first beat's index counts
        if (!beat.first) beat.user[SUB_W+:CFG_IDX_W] = 4'($urandom);
        beats.push_back(beat);
      end
    end
    model_job(beats, tb_cfg[cfg_index], job);
    expected_chan_jobs++;
    foreach (beats[index]) source_queue.push_back(beats[index]);
    if (vectors != 0) begin
      vec_queue.push_back('{job: job, count: vectors, delay: vec_delay, cfg: tb_cfg[cfg_index]
                          });
    end
  endfunction

  function automatic group_t group(input int unsigned subcarrier, input int unsigned rows);
    return '{subcarrier: SUB_W'(subcarrier), rows: rows};
  endfunction

  function automatic lsd_cfg_t random_cfg(input int unsigned nr);
    lsd_cfg_t cfg;
    cfg.nr = 3'(nr);
    cfg.nt = 3'($urandom_range(1, nr));
    cfg.modulation = lsd_mod_e'($urandom_range(0, 3));
    cfg.k = 4'($urandom_range(4, 12));
    cfg.llr_shift = 4'($urandom);
    cfg.llr_clip = 7'($urandom);
    return cfg;
  endfunction

  function automatic logic [31:0] cfg_word(input lsd_cfg_t cfg);
    return {
      1'b0,
      cfg.llr_clip,
      4'd0,
      cfg.llr_shift,
      cfg.k,
      2'd0,
      2'(cfg.modulation),
      1'b0,
      cfg.nr,
      1'b0,
      cfg.nt
    };
  endfunction

  task automatic write_cfg(input int unsigned index, input lsd_cfg_t cfg);
    logic error;
    u_apb.write(12'(ADDR_CFG0 + 16 * index), cfg_word(cfg), 4'b1111, error);
    check(!error, "configuration write refused");
    tb_cfg[index] = cfg;
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    logic error;
    u_apb.read(addr, data, error);
    check(!error && data == expected, $sformatf("%s read %h, expected %h", name, data, expected));
  endtask

  // Waits until every queued job has gone through and both banks are FREE
  task automatic wait_idle();
    int unsigned waited = 0;
    forever begin
      @(negedge clk);
      #(SETTLE);
      if (source_queue.size() == 0 && !presenting && vec_queue.size() == 0 && !vec_busy &&
          release_queue.size() == 0 && markers_out == 0 && bank_state[0] == BANK_FREE &&
          bank_state[1] == BANK_FREE && !qr_in_valid)
        break;
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "jobs did not drain");
    end
  endtask

  task automatic compare_items();
    check(expected_take.size() == 0 && expected_ready.size() == 0, $sformatf(
          "%0d takes and %0d READY times predicted but not seen",
          expected_take.size(),
          expected_ready.size()
          ));
    check(received.size() == expected_items.size(), $sformatf(
          "QR side received %0d items, expected %0d", received.size(), expected_items.size()));
    foreach (expected_items[index]) begin
      if (index >= received.size()) break;
      check(received[index].item == expected_items[index], $sformatf(
            "item %0d is %h, expected %h", index, received[index].item, expected_items[index]));
    end
  endtask

  task automatic flush_now();
    logic error;
    u_apb.write(ADDR_CTRL, 32'h1, 4'b0001, error);
    check(!error && flush, "flush set");
  endtask

  task automatic flush_end();
    logic error;
    u_apb.write(ADDR_CTRL, 32'h0, 4'b0001, error);
    check(!error && !flush, "flush cleared");
    next_job = 0;
  endtask

  // Scenarios
  task automatic test_every_nr();
    for (int unsigned nr = 1; nr <= 4; nr++) begin
      group_t groups[$];
      write_cfg(nr, random_cfg(nr));
      groups = {};
      for (int matrix = 0; matrix < 5; matrix++) groups.push_back(group($urandom, nr));
      queue_job(nr, groups, 3, $urandom_range(1, 5), 0);
    end
    wait_idle();
    compare_items();
  endtask

  task automatic test_throughput();
    group_t groups[$];
    int unsigned first;
    write_cfg(5, random_cfg(4));
    for (int matrix = 0; matrix < 8; matrix++) groups.push_back(group(matrix + 100, 4));
    first = expected_items.size();
    queue_job(5, groups, 0, 2, 0);
    wait_idle();
    compare_items();
    for (int unsigned index = first + 1; index < first + 8; index++) begin
      check(received[index].cycle - received[index-1].cycle == QR_STEP_CYCLES, $sformatf(
            "matrix %0d taken %0d cycles after the previous one",
            index,
            received[index].cycle - received[index-1].cycle
            ));
    end
  endtask

  task automatic test_errors();
    group_t groups[$];
    int unsigned short_before;
    int unsigned index_before;
    short_before = expected_err_short;
    index_before = expected_err_index;

    // Subcarrier changes inside matrices
    write_cfg(6, random_cfg(3));
    groups = {group(10, 2), group(11, 3), group(12, 1), group(13, 3)};
    queue_job(6, groups, 2, 2, 0);

    // A change on the last beat also cuts that one-row matrix short
    write_cfg(7, random_cfg(2));
    groups = {group(20, 2), group(21, 1), group(22, 1)};
    queue_job(7, groups, 2, 1, 0);

    // Last matrix cut short, and a job of one short beat
    write_cfg(8, random_cfg(4));
    groups = {group(30, 4), group(31, 2)};
    queue_job(8, groups, 1, 1, 0);
    write_cfg(10, random_cfg(3));
    groups = {group(40, 1)};
    queue_job(10, groups, 0, 1, 0);

    // One-row matrices: no index error, one beat is a whole job
    write_cfg(11, random_cfg(1));
    groups = {group(50, 1), group(50, 1), group(51, 1)};
    queue_job(11, groups, 1, 1, 0);
    groups = {group(52, 1)};
    queue_job(11, groups, 0, 1, 0);

    wait_idle();
    compare_items();
    check(expected_err_index - index_before == 3, "model index errors");
    check(expected_err_short - short_before == 3, "model short matrices");
    read_check(ADDR_ERR_SHORT, expected_err_short, "ERR_SHORT");
    read_check(ADDR_ERR_INDEX, expected_err_index, "ERR_INDEX");
  endtask

  // Random jobs in batches of four, with QR back-pressure
  task automatic test_random();
    bit stop_hold;
    stop_hold = 1'b0;
    fork
      while (!stop_hold) begin
        @(negedge clk);
        qr_hold = $urandom_range(0, 9) < 3;
      end
      begin
        for (int batch = 0; batch < 12; batch++) begin
          for (int unsigned slot = 0; slot < 4; slot++) begin
            write_cfg(12 + slot, random_cfg($urandom_range(1, 4)));
          end
          for (int unsigned slot = 0; slot < 4; slot++) begin
            group_t   groups[$];
            lsd_cfg_t cfg;
            cfg = tb_cfg[12+slot];
            groups = {};
            repeat ($urandom_range(
                1, 6
            )) begin
              int unsigned rows;
              rows = ($urandom_range(0, 3) == 0) ? $urandom_range(1, cfg.nr) : cfg.nr;
              groups.push_back(group($urandom_range(0, 5), rows));
            end
            queue_job(12 + slot, groups, $urandom_range(0, 3), $urandom_range(1, 4), $urandom_range(
                      0, 60));
          end
          wait_idle();
        end
        stop_hold = 1'b1;
      end
    join
    qr_hold = 1'b0;
    compare_items();
    read_check(ADDR_ERR_SHORT, expected_err_short, "ERR_SHORT");
    read_check(ADDR_ERR_INDEX, expected_err_index, "ERR_INDEX");
  endtask

  // Job n + 2 waits for the bank of job n and starts the cycle after its release
  task automatic test_bank_reuse();
    group_t groups[$];
    int unsigned base;
    lsd_cfg_t cfg;
    base = next_job;
    for (int unsigned offset = 0; offset < 4; offset++) begin
      write_cfg(12 + offset, random_cfg($urandom_range(1, 4)));
    end
    for (int unsigned offset = 0; offset < 4; offset++) begin
      groups = {};
      cfg = tb_cfg[12+offset];
      for (int matrix = 0; matrix < 3; matrix++) groups.push_back(group($urandom, cfg.nr));
      queue_job(12 + offset, groups, 1, (offset % 2 == 0) ? 1 : 3, (offset == 0) ? 400 : 0);
    end

    // Job n + 2 is presented while job n still holds the bank
    repeat (300) @(negedge clk);
    #(SETTLE);
    check(first_present_edge.exists(base + 2) && !first_accept_edge.exists(base + 2),
          "job n + 2 waits for its bank");
    check(bank_state[base%2] == BANK_READY && bank_job[base%2] == 16'(base),
          "bank of job n still READY for it");
    read_check(ADDR_STATUS, {
               26'd0,
               1'b0,
               bank_state[0] == BANK_LOADING || bank_state[1] == BANK_LOADING,
               2'(bank_state[1]),
               2'(bank_state[0])
               }, "STATUS");

    wait_idle();
    compare_items();
    check(first_accept_edge[base+2] == release_edge[base] + 1, $sformatf(
          "job n + 2 started in cycle %0d, bank freed in cycle %0d",
          first_accept_edge[base+2],
          release_edge[base]
          ));
    check(first_accept_edge[base+3] > release_edge[base+1], "job n + 3 after the release of n + 1");
    read_check(ADDR_BANK0_JOB + 4 * ((base + 2) % 2), base + 2, "BANKn_JOB of job n + 2");
  endtask

  // An APB write to an entry in the cycle its job copies it: the job gets the old value
  task automatic test_copy_race();
    lsd_cfg_t old_cfg;
    lsd_cfg_t new_cfg;
    int unsigned job;
    int unsigned write_edge;
    group_t groups[$];
    logic error;

    old_cfg = random_cfg(2);
    new_cfg = random_cfg(3);
    write_cfg(9, old_cfg);
    wait_idle();
    job = next_job;
    groups = {group(60, 2), group(61, 2)};
    fork
      begin
        u_apb.write(12'(ADDR_CFG0 + 16 * 9), cfg_word(new_cfg), 4'b1111, error);
        write_edge = cycle;
      end
      begin
        #(2 * SETTLE);
        queue_job(9, groups, 0, 1, 0);
      end
    join
    check(!error, "racing configuration write refused");
    tb_cfg[9] = new_cfg;
    wait_idle();
    compare_items();
    check(first_accept_edge[job] == write_edge, $sformatf(
          "first beat in cycle %0d, write in cycle %0d", first_accept_edge[job], write_edge));

    // The next job gets the new value
    groups = {group(62, 3)};
    queue_job(9, groups, 0, 1, 0);
    wait_idle();
    compare_items();
  endtask

  // Flush with a beat stalled on the input, and flush in the middle of a matrix
  task automatic test_flush();
    group_t groups[$];
    int unsigned received_before;
    int unsigned waited;
    int unsigned discarded_before;
    lsd_cfg_t cfg;

    // Stalled beat
    wait_idle();
    qr_hold = 1'b1;
    write_cfg(3, random_cfg(2));
    groups = {};
    for (int matrix = 0; matrix < 6; matrix++) groups.push_back(group(70 + matrix, 2));
    received_before = received.size();
    queue_job(3, groups, 0, 0, 0);
    waited = 0;
    while (stall_cycles < 5) begin
      @(negedge clk);
      waited++;
      if (waited > 100) $fatal(1, "no stalled beat");
    end
    discarded_before = discarded;
    flush_now();
    qr_hold = 1'b0;
    source_queue.delete();
    @(negedge clk);
    check(discarded == discarded_before + 1, "stalled beat taken in the flush");
    expected_items = expected_items[0:received_before-1];
    expected_chan_jobs--;
    repeat (50) begin
      @(negedge clk);
      #(SETTLE);
      check(s_axis_chan_tready && !qr_in_valid, "input open and QR side quiet in the flush");
      check(bank_state[0] == BANK_FREE && bank_state[1] == BANK_FREE && bank_job == '0,
            "banks FREE in the flush");
    end
    check(received.size() == received_before, "no item, no marker in the flush");
    flush_end();

    // The next job is job 0 on bank 0 and starts clean
    cfg = random_cfg(3);
    write_cfg(4, cfg);
    groups = {group(80, 3), group(81, 3)};
    queue_job(4, groups, 1, 2, 0);
    wait_idle();
    compare_items();
    read_check(ADDR_BANK0_JOB, 0, "BANK0_JOB after the flush");

    // Flush with two rows of a four-row matrix held
    write_cfg(5, random_cfg(4));
    groups = {group(90, 4), group(91, 4)};
    received_before = expected_items.size();
    queue_job(5, groups, 0, 0, 0);
    source_queue[source_queue.size()-2].gap = 200;
    waited = 0;
    while (!(source_queue.size() == 2 && !presenting)) begin
      @(negedge clk);
      waited++;
      if (waited > 200) $fatal(1, "job did not reach its pause");
    end
    repeat (20) @(negedge clk);
    check(received.size() == received_before + 1, "first matrix taken before the flush");
    flush_now();
    source_queue.delete();
    expected_items = expected_items[0:received_before];
    expected_chan_jobs--;
    repeat (10) @(negedge clk);
    check(received.size() == received_before + 1, "no marker in the flush");
    flush_end();

    // A two-row matrix must not pick up the held rows
    write_cfg(6, random_cfg(2));
    groups = {group(91, 2), group(92, 2)};
    queue_job(6, groups, 0, 1, 0);
    wait_idle();
    compare_items();
  endtask

  initial begin
    group_t first_groups[$];
    rst_n   = 1'b0;
    qr_hold = 1'b0;
    for (int index = 0; index < NUM_CFG; index++) begin
      tb_cfg[index] = '{
          nt: 3'd1,
          nr: 3'd1,
          modulation: MOD_QPSK,
          k: 4'd4,
          llr_shift: 4'd0,
          llr_clip: 7'd127
      };
    end
    // A job on the reset configuration, offered in reset. Its first beat waits through cycle 0
    // after the release and is taken in cycle 1, whose closing edge is edge 2 here.
    first_groups = {group(1, 1), group(2, 1)};
    queue_job(0, first_groups, 0, 1, 0);
    repeat (4) @(negedge clk);
    #(SETTLE);
    check(s_axis_chan_tvalid && !s_axis_chan_tready, "beat offered and tready low in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #(SETTLE);
    check(s_axis_chan_tvalid && !s_axis_chan_tready,
          "beat offered and tready low in the first cycle after reset");
    @(negedge clk);
    #(SETTLE);
    check(s_axis_chan_tready, "tready high in the second cycle after reset");
    wait_idle();
    compare_items();
    check(first_accept_edge.exists(0) && first_accept_edge[0] == 2, $sformatf(
          "first beat after reset taken at edge %0d, expected 2",
          first_accept_edge.exists(
              0
          ) ? first_accept_edge[0] : 0
          ));

    test_every_nr();
    test_throughput();
    test_errors();
    test_bank_reuse();
    test_random();
    test_copy_race();
    test_flush();

    read_check(ADDR_ERR_SHORT, expected_err_short, "ERR_SHORT");
    read_check(ADDR_ERR_INDEX, expected_err_index, "ERR_INDEX");
    read_check(ADDR_CHAN_JOBS, expected_chan_jobs, "CHAN_JOBS");
    check(clear_pulses[0] == expected_clears[0] && clear_pulses[1] == expected_clears[1], $sformatf(
          "bank_clear pulses %0d %0d, expected %0d %0d",
          clear_pulses[0],
          clear_pulses[1],
          expected_clears[0],
          expected_clears[1]
          ));

    if (REAL_QR) begin
      check(take_checks == received.size() && ready_checks == expected_chan_jobs, $sformatf(
            "%0d takes and %0d READY times compared for %0d items and %0d jobs",
            take_checks,
            ready_checks,
            received.size(),
            expected_chan_jobs
            ));
      $display("%0d QR takes and %0d READY times matched the formula", take_checks, ready_checks);
    end
    $display("%0d checks, %0d failures, %0d items", checks, failures, received.size());
    if (failures != 0 || checks == 0) $fatal(1, "channel interface test failed");
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(2ms);
    $fatal(1, "timeout");
  end

endmodule

bind tb_lsd_chan lsd_jobs_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .flush             (flush),
    .cfg_table         (cfg_table),
    .err_count         (u_regs.err_count_q),
    .s_axis_chan_tvalid(s_axis_chan_tvalid),
    .s_axis_chan_tready(s_axis_chan_tready),
    .s_axis_chan_tdata (s_axis_chan_tdata),
    .s_axis_chan_tuser (s_axis_chan_tuser),
    .s_axis_chan_tlast (s_axis_chan_tlast),
    .chan_bank_free    (chan_bank_free),
    .chan_bank         (chan_bank),
    .chan_job_start    (chan_job_start),
    .chan_job_end      (chan_job_end),
    .qr_in_valid       (qr_in_valid),
    .qr_in_ready       (qr_in_ready),
    .qr_in             (qr_in),
    .qr_done_valid     (qr_done_valid),
    .qr_done_bank      (qr_done_bank),
    .vec_accept        (vec_accept),
    .vec_last          (vec_last),
    .vec_bank_ok       (vec_bank_ok),
    .vec_bank          (vec_bank),
    .vec_bank_release  (vec_bank_release),
    .vec_release_bank  (vec_release_bank),
    .bank_state        (bank_state),
    .bank_job          (bank_job)
);

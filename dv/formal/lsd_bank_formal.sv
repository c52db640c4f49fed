// Bank ownership: the channel interface and the bank control, with the QR unit and the vector path
// reduced to their handshakes
module lsd_bank_formal
  import lsd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input lsd_cfg_t [    NUM_CFG-1:0] cfg_table,
    input logic                       s_axis_chan_tvalid,
    input logic     [  AXIS_IN_W-1:0] s_axis_chan_tdata,
    input logic     [CHAN_USER_W-1:0] s_axis_chan_tuser,
    input logic                       s_axis_chan_tlast,
    input logic                       qr_in_ready,
    input logic                       qr_leave,
    input logic                       advance,
    input logic                       vec_try,
    input logic                       vec_tlast
);

  localparam int unsigned JOB_W = 16;
  localparam int unsigned READ_STAGES = 3;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= started && rst_n;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_CFG; entry++) assume (cfg_legal(cfg_table[entry]));
  end

  logic s_axis_chan_tready;
  logic chan_bank_free;
  logic chan_bank;
  logic chan_job_start;
  lsd_cfg_t chan_job_cfg;
  logic chan_job_end;
  logic chan_busy;
  logic qr_in_valid;
  lsd_qr_in_t qr_in;
  logic err_short;
  logic err_index;
  logic qr_done_valid;
  logic qr_done_bank;
  logic [1:0] bank_clear;
  logic chan_job_done;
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
  logic [1:0][JOB_W-1:0] bank_job;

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

  // QR unit: markers leave in order, each at a free time after it entered, and flush drops them
  logic [1:0] marker_count_q;
  logic [1:0] marker_bank_q;

  assign qr_done_valid = qr_leave && (marker_count_q != '0) && !flush;
  assign qr_done_bank  = marker_bank_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_count_q <= '0;
      marker_bank_q  <= '0;
    end else if (flush) begin
      marker_count_q <= '0;
    end else begin
      if (qr_done_valid) begin
        marker_bank_q[0] <= marker_bank_q[1];
      end
      if (chan_job_end) begin
        marker_bank_q[marker_count_q-2'(qr_done_valid)] <= qr_in.bank;
      end
      marker_count_q <= marker_count_q + 2'(chan_job_end) - 2'(qr_done_valid);
    end
  end

  // Vector path as the dispatcher drives it: acceptance only with the bank ready, and the release
  // three advance cycles after the last vector of a job
  logic vec_first_q;
  logic [READ_STAGES-1:0] read_last_q;
  logic [READ_STAGES-1:0] read_bank_q;
  logic release_q;
  logic release_bank_q;

  assign vec_accept = vec_try && advance && vec_bank_ok && !flush;
  assign vec_first = vec_accept && vec_first_q;
  assign vec_last = vec_accept && vec_tlast;
  assign vec_bank_release = release_q;
  assign vec_release_bank = release_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_first_q <= 1'b1;
      read_last_q <= '0;
      read_bank_q <= '0;
      release_q <= 1'b0;
      release_bank_q <= 1'b0;
    end else if (flush) begin
      vec_first_q <= 1'b1;
      read_last_q <= '0;
      release_q   <= 1'b0;
    end else begin
      if (vec_accept) begin
        vec_first_q <= vec_tlast;
      end
      if (advance) begin
        read_last_q <= {read_last_q[READ_STAGES-2:0], vec_last};
        read_bank_q <= {read_bank_q[READ_STAGES-2:0], vec_bank};
      end
      release_q <= advance && read_last_q[READ_STAGES-1];
      if (advance && read_last_q[READ_STAGES-1]) begin
        release_bank_q <= read_bank_q[READ_STAGES-1];
      end
    end
  end

  // Own job numbers: channel jobs started and turned READY, vector jobs whose last vector is in
  logic [JOB_W-1:0] chan_started_q;
  logic [JOB_W-1:0] chan_ready_q;
  logic [JOB_W-1:0] chan_ended_q;
  logic [JOB_W-1:0] vec_job_q;
  logic [JOB_W-1:0] released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_started_q <= '0;
      chan_ended_q <= '0;
      chan_ready_q <= '0;
      vec_job_q <= '0;
      released_q <= '0;
    end else if (flush) begin
      chan_started_q <= '0;
      chan_ended_q <= '0;
      chan_ready_q <= '0;
      vec_job_q <= '0;
      released_q <= '0;
    end else begin
      chan_started_q <= chan_started_q + JOB_W'(chan_job_start);
      chan_ended_q <= chan_ended_q + JOB_W'(chan_job_end);
      chan_ready_q <= chan_ready_q + JOB_W'(qr_done_valid);
      vec_job_q <= vec_job_q + JOB_W'(vec_last);
      released_q <= released_q + JOB_W'(vec_bank_release);
    end
  end

  // State that a job's bank must be in
  function automatic logic holds(input lsd_bank_state_e [1:0] state,
                                 input logic [1:0][JOB_W-1:0] owner, input logic [JOB_W-1:0] job,
                                 input logic loading);
    if (loading) return (state[job[0]] == BANK_LOADING) && (owner[job[0]] == job);
    return ((state[job[0]] == BANK_READY) || (state[job[0]] == BANK_ACTIVE)) &&
        (owner[job[0]] == job);
  endfunction

  logic [JOB_W-1:0] loading_jobs;
  logic [JOB_W-1:0] ready_jobs;

  assign loading_jobs = chan_started_q - chan_ready_q;
  assign ready_jobs   = chan_ready_q - vec_job_q;

  // Every started job that is not READY loads into its own bank
  loading_own_bank_a :
  assert property (@(posedge clk) !rst_n || flush || (loading_jobs == '0) || holds(
      bank_state, bank_job, chan_ready_q, 1'b1
  ));

  loading_second_bank_a :
  assert property (@(posedge clk) !rst_n || flush || (loading_jobs < JOB_W'(2)) || holds(
      bank_state, bank_job, chan_ready_q + 1'b1, 1'b1
  ));

  // The current vector job's bank is READY or ACTIVE for it once its channels are in, and the
  // vector path sees it so
  vector_job_bank_a :
  assert property (@(posedge clk) !rst_n || flush || (ready_jobs == '0) || holds(
      bank_state, bank_job, vec_job_q, 1'b0
  ));

  vec_bank_ok_a :
  assert property (@(posedge clk) !rst_n || flush || (vec_bank_ok == (ready_jobs != '0)));

  // A vector of job n only while bank n mod 2 is READY or ACTIVE for job n
  accept_own_bank_a :
  assert property (@(posedge clk) !rst_n || !vec_accept || ((vec_bank == vec_job_q[0]) && holds(
      bank_state, bank_job, vec_job_q, 1'b0
  )));

  // A channel job only on a FREE bank
  start_free_bank_a :
  assert property (@(posedge clk) !rst_n || flush || !chan_job_start ||
                   ((chan_bank == chan_started_q[0]) && (bank_state[chan_started_q[0]] == BANK_FREE)));

  // A bank keeps its job from LOADING until it is FREE again
  lsd_bank_state_e [1:0] state_q;
  logic [1:0][JOB_W-1:0] owner_q;
  logic flush_q;

  always_ff @(posedge clk) begin
    state_q <= bank_state;
    owner_q <= bank_job;
    flush_q <= flush;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    owner_kept_a :
    assert property (@(posedge clk) !rst_n || !started_q || flush_q ||
                     (state_q[bank] == BANK_FREE) || (bank_state[bank] == BANK_FREE) ||
                     (bank_job[bank] == owner_q[bank]));
  end

  // The configuration announced for the next cycle is the one shown then
  lsd_cfg_t cfg_next_q;
  logic running_q;

  always_ff @(posedge clk) begin
    cfg_next_q <= vec_cfg_next;
    running_q  <= rst_n;
  end

  cfg_next_a :
  assert property (@(posedge clk) !rst_n || !running_q || (vec_cfg == cfg_next_q));

  // At most one job ahead on each path, so two banks are enough
  jobs_bound_a :
  assert property (@(posedge clk) !rst_n ||
                   ((loading_jobs + ready_jobs) <= JOB_W'(2)) && (32'(marker_count_q) <= 2));

  // Lemmas for the induction: each bank against the job that holds it
  logic banks_ok;

  always_comb begin
    logic [JOB_W-1:0] held;
    logic [JOB_W-1:0] job;
    logic present;
    lsd_bank_state_e expected;
    held = chan_started_q - released_q;
    banks_ok = held <= JOB_W'(2);
    for (int unsigned bank = 0; bank < 2; bank++) begin
      job = (released_q[0] == 1'(bank)) ? released_q : released_q + 1'b1;
      present = (held == JOB_W'(2)) || ((held == JOB_W'(1)) && (released_q[0] == 1'(bank)));
      if (job - released_q >= chan_ready_q - released_q) expected = BANK_LOADING;
      else if (job - released_q < vec_job_q - released_q) expected = BANK_ACTIVE;
      else if (job == vec_job_q && !vec_first_q) expected = BANK_ACTIVE;
      else expected = BANK_READY;
      if (!present && bank_state[bank] != BANK_FREE) banks_ok = 1'b0;
      if (present && (bank_state[bank] != expected || bank_job[bank] != job)) banks_ok = 1'b0;
    end
  end

  logic counts_ok;

  always_comb begin
    logic [JOB_W-1:0] pending;
    logic [2:0] in_job;
    logic [JOB_W-1:0] next_release;
    pending = JOB_W'(release_q);
    for (int unsigned stage = 0; stage < READ_STAGES; stage++) begin
      pending = pending + JOB_W'(read_last_q[stage]);
    end
    counts_ok = (u_bank_ctrl.chan_job_q == chan_ended_q) && (u_bank_ctrl.vec_job_q == vec_job_q) &&
        (chan_started_q - chan_ended_q <= JOB_W'(1)) &&
        (JOB_W'(marker_count_q) == chan_ended_q - chan_ready_q) &&
        (chan_ready_q - released_q <= chan_started_q - released_q) &&
        (vec_job_q - released_q <= chan_ready_q - released_q) && (vec_job_q - released_q == pending) &&
        (!release_q || (release_bank_q == released_q[0])) &&
        (vec_first_q || (vec_job_q - released_q < chan_ready_q - released_q)) &&
        ((marker_count_q == '0) || (marker_bank_q[0] == chan_ready_q[0])) &&
        ((marker_count_q < 2'd2) || (marker_bank_q[1] != chan_ready_q[0])) &&
        ((chan_started_q == chan_ended_q) || (u_chan_if.job_bank_q == chan_ended_q[0])) &&
        (!(u_chan_if.out_valid_q && u_chan_if.out_q.marker) ||
         (u_chan_if.out_q.bank == chan_ended_q[0]));
    next_release = released_q + JOB_W'(release_q);
    for (int stage = READ_STAGES - 1; stage >= 0; stage--) begin
      if (read_last_q[stage]) begin
        if (read_bank_q[stage] != next_release[0]) counts_ok = 1'b0;
        next_release = next_release + 1'b1;
      end
    end
    in_job = {
      u_chan_if.in_job_q, u_chan_if.marker_owed_q, u_chan_if.out_valid_q && u_chan_if.out_q.marker
    };
    if ((chan_started_q != chan_ended_q) != (in_job != '0) || ((in_job & (in_job - 3'd1)) != '0)) begin
      counts_ok = 1'b0;
    end
  end

  banks_a :
  assert property (@(posedge clk) !rst_n || flush || banks_ok);

  counts_a :
  assert property (@(posedge clk) !rst_n || flush || counts_ok);

endmodule

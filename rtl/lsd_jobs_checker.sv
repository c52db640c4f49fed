// Assertions for the APB slave, the channel input and the bank control, bound beside them
module lsd_jobs_checker
  import lsd_pkg::*;
#(
    parameter bit CHECK_STREAM = 1'b1,
    parameter bit CHECK_BANKS = 1'b1,
    localparam int unsigned JOB_W = 16,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned NUM_ERR = 5
) (
    input logic clk,
    // The reset checks sample rst_n on the clock on purpose
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,

    // Register state
    input logic                                flush,
    input lsd_cfg_t [NUM_CFG-1:0]              cfg_table,
    input logic     [NUM_ERR-1:0][COUNT_W-1:0] err_count,

    // Channel rows
    input logic                   s_axis_chan_tvalid,
    input logic                   s_axis_chan_tready,
    input logic [  AXIS_IN_W-1:0] s_axis_chan_tdata,
    input logic [CHAN_USER_W-1:0] s_axis_chan_tuser,
    input logic                   s_axis_chan_tlast,

    // Channel job and QR unit
    input logic       chan_bank_free,
    input logic       chan_bank,
    input logic       chan_job_start,
    input logic       chan_job_end,
    input logic       qr_in_valid,
    input logic       qr_in_ready,
    input lsd_qr_in_t qr_in,
    input logic       qr_done_valid,
    input logic       qr_done_bank,

    // Vector path
    input logic vec_accept,
    input logic vec_last,
    input logic vec_bank_ok,
    input logic vec_bank,
    input logic vec_bank_release,
    input logic vec_release_bank,

    // Banks
    input lsd_bank_state_e [1:0]            bank_state,
    input logic            [1:0][JOB_W-1:0] bank_job
);

  localparam logic [APB_ADDR_W-3:0] WORD_ERR_FIRST = 10'h00C;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB slave
  logic apb_access;
  logic apb_write_done;
  logic apb_refused_write;
  logic [APB_ADDR_W+APB_DATA_W+4:0] apb_request;

  assign apb_access = psel && penable;
  assign apb_write_done = pready && pwrite && !pslverr;
  assign apb_refused_write = pready && pwrite && pslverr;
  assign apb_request = {paddr, pwrite, pwdata, pstrb};

  // Previous cycle, kept in registers because the simulator mixes up the antecedents of |=>
  // properties across generate blocks
  logic apb_setup_past_q;
  logic apb_refused_write_past_q;
  logic [APB_ADDR_W+APB_DATA_W+4:0] apb_request_past_q;
  lsd_cfg_t [NUM_CFG-1:0] cfg_table_past_q;
  logic flush_past_q;

  always_ff @(posedge clk) begin
    apb_setup_past_q <= psel && !penable;
    apb_refused_write_past_q <= apb_refused_write;
    apb_request_past_q <= apb_request;
    cfg_table_past_q <= cfg_table;
    flush_past_q <= flush;
  end

  // Low in reset and in the first cycle after the release, high from the second on
  logic released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  a_apb_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  a_apb_ready_after_release :
  assert property (disable iff (1'b0) !released_q |-> !pready);

  a_apb_ready_in_access :
  assert property (pready |-> apb_access);

  a_apb_no_wait_state :
  assert property (apb_access && released_q |-> pready);

  a_apb_error_in_access :
  assert property (pslverr |-> pready);

  a_apb_refused_write_keeps_state :
  assert property (apb_refused_write_past_q |->
                   (cfg_table == cfg_table_past_q) && (flush == flush_past_q));

  // Master side, so a broken bus model shows up here
  a_apb_access_after_setup :
  assert property (apb_setup_past_q |-> psel && penable);

  a_apb_enable_with_select :
  assert property (penable |-> psel);

  a_apb_stable_in_access :
  assert property (apb_setup_past_q && penable |-> apb_request === apb_request_past_q);

  // Table entries stay legal
  for (genvar entry = 0; entry < NUM_CFG; entry++) begin : g_cfg
    a_cfg_legal :
    assert property (cfg_legal(cfg_table[entry]));
  end

  // Error counters step by one, saturate and drop to zero only on a write
  for (genvar counter = 0; counter < NUM_ERR; counter++) begin : g_err
    localparam logic [APB_ADDR_W-3:0] WORD = WORD_ERR_FIRST + counter;
    logic clear_write;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] count_past_q;
    logic clear_past_q;

    assign clear_write = apb_write_done && (paddr[APB_ADDR_W-1:2] == WORD);
    assign count = err_count[counter];

    always_ff @(posedge clk) begin
      count_past_q <= count;
      clear_past_q <= clear_write;
    end

    a_err_step :
    assert property ((count != count_past_q) |-> (count == count_past_q + 1'b1) || (count == '0));

    a_err_saturates :
    assert property ((count_past_q == '1) && !clear_past_q |-> count == '1);

    a_err_clear_by_write :
    assert property (clear_past_q |-> count == '0);

    a_err_zero_only_by_write :
    assert property ((count_past_q != '0) && !clear_past_q |-> count != '0);
  end

  if (CHECK_STREAM) begin : g_stream
    logic chan_accept;
    logic chan_first_q;
    logic chan_first_accept;
    logic marker_taken;
    logic marker_due_q;
    logic [AXIS_IN_W+CHAN_USER_W:0] chan_beat;

    assign chan_accept = s_axis_chan_tvalid && s_axis_chan_tready && !flush;
    assign chan_first_accept = chan_accept && chan_first_q;
    assign chan_beat = {s_axis_chan_tdata, s_axis_chan_tuser, s_axis_chan_tlast};
    assign marker_taken = qr_in_valid && qr_in_ready && qr_in.marker;

    // Previous cycle
    logic [AXIS_IN_W+CHAN_USER_W:0] chan_beat_past_q;
    lsd_qr_in_t qr_in_past_q;
    logic chan_stall_past_q;
    logic qr_stall_past_q;

    always_ff @(posedge clk) begin
      chan_beat_past_q <= chan_beat;
      qr_in_past_q <= qr_in;
      chan_stall_past_q <= s_axis_chan_tvalid && !s_axis_chan_tready;
      qr_stall_past_q <= qr_in_valid && !qr_in_ready && !flush;
    end

    // First beat of a job, from tlast alone
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_first_q <= 1'b1;
      end else if (flush || chan_accept) begin
        chan_first_q <= flush || s_axis_chan_tlast;
      end
    end

    // A job has started and its marker is still to come
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marker_due_q <= 1'b0;
      end else if (flush || chan_job_end || chan_first_accept) begin
        marker_due_q <= !flush && !chan_job_end;
      end
    end

    // Stream handshake
    a_chan_ready_in_reset :
    assert property (disable iff (1'b0) !rst_n |-> !s_axis_chan_tready);

    a_chan_ready_after_release :
    assert property (disable iff (1'b0) !released_q |-> !s_axis_chan_tready);

    a_chan_ready_in_flush :
    assert property (flush |-> s_axis_chan_tready);

    a_chan_source_holds_beat :
    assert property (chan_stall_past_q |-> s_axis_chan_tvalid && (chan_beat == chan_beat_past_q));

    // Job start
    a_chan_first_beat_on_free_bank :
    assert property (chan_first_accept |-> chan_bank_free && (bank_state[chan_bank] == BANK_FREE));

    a_chan_job_start_follows_first_beat :
    assert property (chan_job_start == chan_first_accept);

    // QR handshake and markers
    a_qr_holds_item :
    assert property (qr_stall_past_q |-> flush || (qr_in_valid && (qr_in == qr_in_past_q)));

    a_qr_quiet_in_flush :
    assert property (flush |-> !qr_in_valid);

    a_job_end_is_marker :
    assert property (chan_job_end == marker_taken);

    a_marker_after_job_start :
    assert property (marker_taken |-> marker_due_q);

    a_flush_no_job_start :
    assert property (flush |-> !chan_job_start);
  end

  if (CHECK_BANKS) begin : g_banks
    localparam logic [JOB_W-1:0] NEXT_JOB = 1;
    logic [JOB_W-1:0] chan_job_q;
    logic [JOB_W-1:0] vec_job_q;
    logic [JOB_W-1:0] owner_distance;
    logic both_owned;
    logic vec_bank_usable;

    // Own job numbers, kept apart from the bank control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_job_q <= '0;
      end else if (flush || chan_job_end) begin
        chan_job_q <= flush ? '0 : chan_job_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vec_job_q <= '0;
      end else if (flush || (vec_accept && vec_last)) begin
        vec_job_q <= flush ? '0 : vec_job_q + 1'b1;
      end
    end

    // Channel jobs started and turned READY, for the ownership twins of the formal proof
    logic [JOB_W-1:0] chan_started_q;
    logic [JOB_W-1:0] chan_ready_q;
    logic [JOB_W-1:0] chan_ready_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_started_q <= '0;
        chan_ready_q   <= '0;
      end else if (flush) begin
        chan_started_q <= '0;
        chan_ready_q   <= '0;
      end else begin
        chan_started_q <= chan_started_q + JOB_W'(chan_job_start);
        chan_ready_q   <= chan_ready_q + JOB_W'(qr_done_valid);
      end
    end

    assign chan_ready_next = chan_ready_q + 1'b1;

    // Previous cycle
    logic chan_job_start_past_q;
    logic qr_done_past_q;
    logic vec_accept_past_q;
    logic vec_release_past_q;

    always_ff @(posedge clk) begin
      chan_job_start_past_q <= chan_job_start;
      qr_done_past_q <= qr_done_valid;
      vec_accept_past_q <= vec_accept;
      vec_release_past_q <= vec_bank_release;
    end

    assign owner_distance = bank_job[1] - bank_job[0];
    assign both_owned = (bank_state[0] != BANK_FREE) && (bank_state[1] != BANK_FREE);
    assign vec_bank_usable = (vec_bank == vec_job_q[0]) && (bank_job[vec_bank] == vec_job_q) &&
        ((bank_state[vec_bank] == BANK_READY) || (bank_state[vec_bank] == BANK_ACTIVE));

    // Ownership
    a_banks_hold_neighbour_jobs :
    assert property (both_owned |-> (owner_distance == NEXT_JOB) || (owner_distance == '1));

    a_chan_start_on_free_bank :
    assert property (chan_job_start && !flush |-> bank_state[chan_job_q[0]] == BANK_FREE);

    a_qr_done_on_loading_bank :
    assert property (qr_done_valid && !flush |-> bank_state[qr_done_bank] == BANK_LOADING);

    a_vec_ok_matches_banks :
    assert property (vec_bank_ok == vec_bank_usable);

    a_vec_accept_own_bank :
    assert property (vec_accept |-> vec_bank_usable);

    a_release_active_bank :
    assert property (vec_bank_release && !flush |-> bank_state[vec_release_bank] == BANK_ACTIVE);

    // Every started job that is not READY loads into its own bank, and the current vector job's
    // bank is READY or ACTIVE for it once its channels are in
    a_loading_own_bank :
    assert property (!flush && (chan_started_q != chan_ready_q) |->
                     (bank_state[chan_ready_q[0]] == BANK_LOADING) &&
                     (bank_job[chan_ready_q[0]] == chan_ready_q));

    a_loading_second_bank :
    assert property (!flush && (chan_started_q - chan_ready_q == JOB_W'(2)) |->
                     (bank_state[chan_ready_next[0]] == BANK_LOADING) &&
                     (bank_job[chan_ready_next[0]] == chan_ready_next));

    a_vector_job_bank :
    assert property (!flush && (chan_ready_q != vec_job_q) |-> vec_bank_usable);

    a_vec_ok_when_ready :
    assert property (!flush |-> vec_bank_ok == (chan_ready_q != vec_job_q));

    // Transitions
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      localparam logic BANK = bank;
      lsd_bank_state_e state;
      lsd_bank_state_e state_past_q;
      logic entered;

      assign state   = bank_state[bank];
      assign entered = state != state_past_q;

      logic [JOB_W-1:0] owner_past_q;

      always_ff @(posedge clk) begin
        state_past_q <= state;
        owner_past_q <= bank_job[bank];
      end

      a_owner_kept :
      assert property (!flush_past_q && (state_past_q != BANK_FREE) && (state != BANK_FREE) |->
                       bank_job[bank] == owner_past_q);

      a_owner_parity :
      assert property ((state != BANK_FREE) |-> bank_job[bank][0] == BANK);

      a_loading_from_free :
      assert property (entered && (state == BANK_LOADING) |->
                       (state_past_q == BANK_FREE) && chan_job_start_past_q &&
                       (bank_job[bank] == chan_job_q));

      a_ready_from_loading :
      assert property (entered && (state == BANK_READY) |->
                       (state_past_q == BANK_LOADING) && qr_done_past_q);

      a_active_from_ready :
      assert property (entered && (state == BANK_ACTIVE) |->
                       (state_past_q == BANK_READY) && vec_accept_past_q);

      a_free_from_active :
      assert property (entered && (state == BANK_FREE) |->
                       flush_past_q || ((state_past_q == BANK_ACTIVE) && vec_release_past_q));
    end

    // Flush
    a_flush_empties_banks :
    assert property (flush_past_q |->
                     (bank_state[0] == BANK_FREE) && (bank_state[1] == BANK_FREE) && (bank_job == '0));
  end

  // Inputs a disabled group leaves unread, and the payload that the testbenches check
  logic unused_bits;
  assign unused_bits = ^{
    s_axis_chan_tvalid,
    s_axis_chan_tready,
    s_axis_chan_tdata,
    s_axis_chan_tuser,
    s_axis_chan_tlast,
    chan_bank_free,
    chan_bank,
    chan_job_start,
    chan_job_end,
    qr_in_valid,
    qr_in_ready,
    qr_in,
    qr_done_valid,
    qr_done_bank,
    vec_accept,
    vec_last,
    vec_bank_ok,
    vec_bank,
    vec_bank_release,
    vec_release_bank,
    bank_state,
    bank_job
  };

endmodule

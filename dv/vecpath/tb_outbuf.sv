// Output buffer with random tready, the advance threshold and lead, and flushes with a presented
// beat
module tb_outbuf #(
    parameter int NUM_CYCLES = 60000
);
  import lsd_pkg::*;

  localparam int FILL_LIMIT = 6;
  localparam int LEAD = 2;
  localparam int MAX_FLIGHT = 60;

  logic clk;
  logic rst_n;
  logic flush;
  logic beat_valid;
  logic [AXIS_OUT_W-1:0] beat_llr;
  logic [LLR_USER_W-1:0] beat_user;
  logic beat_last;
  logic advance_lead;
  logic [LEAD-1:0] lead_delay_q;
  logic advance;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [AXIS_OUT_W-1:0] m_axis_llr_tdata;
  logic [LLR_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic vec_accept;
  logic beat_taken;
  logic vec_job_done;
  logic vec_busy;

  lsd_outbuf dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .beat_valid       (beat_valid),
      .beat_llr         (beat_llr),
      .beat_user        (beat_user),
      .beat_last        (beat_last),
      .advance_lead     (advance_lead),
      .advance          (advance),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // The distribution tree, the lead delayed by two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lead_delay_q <= '1;
    else lead_delay_q <= {lead_delay_q[LEAD-2:0], advance_lead};
  end

  assign advance = lead_delay_q[LEAD-1];

  typedef struct {
    logic [AXIS_OUT_W-1:0] llr;
    logic [LLR_USER_W-1:0] user;
    logic last;
  } beat_t;

  beat_t fifo[$];
  int waiting;
  int flight;
  bit expect_taken;
  bit expect_done;

  int errors;
  int written;
  int taken;
  int kept;
  int dropped;
  int flushes;
  int frozen_cycles;
  int max_level;
  int serial;
  int mode;
  int fixed_mode;
  int toggle_left;
  int flush_window_cycles;
  int flush_frozen_cycles;
  int required_level = OUT_FIFO_DEPTH;

  function automatic beat_t new_beat(input int number);
    beat_t beat;
    for (int i = 0; i < AXIS_OUT_W; i += 32) beat.llr[i+:32] = $urandom();
    beat.llr[31:0] = number;
    beat.user = LLR_USER_W'($urandom());
    beat.last = ($urandom_range(9) == 0);
    return beat;
  endfunction

  function automatic bit random_ready(input int mode_select);
    case (mode_select)
      0: return 1'b1;
      1: return ($urandom_range(99) < 50);
      2: return ($urandom_range(99) < 10);
      default: return ($urandom_range(99) < 80);
    endcase
  endfunction

  task automatic error(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  initial begin
    int seed;
    bit handshake;
    beat_t beat;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    written = 0;
    taken = 0;
    kept = 0;
    dropped = 0;
    flushes = 0;
    frozen_cycles = 0;
    max_level = 0;
    serial = 0;
    mode = 0;
    toggle_left = 1;
    flush_window_cycles = 0;
    flush_frozen_cycles = 0;
    // +mode=4 holds tready high for one cycle and low for one or two, which keeps the fill around
    // the advance limit
    if (!$value$plusargs("mode=%d", fixed_mode)) fixed_mode = -1;
    if (fixed_mode >= 0) mode = fixed_mode;
    waiting = 0;
    flight = 0;
    expect_taken = 0;
    expect_done = 0;

    rst_n = 1'b0;
    flush = 1'b0;
    beat_valid = 1'b0;
    beat_llr = '0;
    beat_user = '0;
    beat_last = 1'b0;
    m_axis_llr_tready = 1'b0;
    vec_accept = 1'b0;
    repeat (2) @(posedge clk);
    if (m_axis_llr_tvalid !== 1'b0) error("tvalid high in reset");
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(posedge clk);

      // Outputs of the cycle that ends here
      if (m_axis_llr_tvalid !== (fifo.size() != 0)) error("tvalid differs from the model");
      if (advance_lead !== (fifo.size() < FILL_LIMIT)) error("lead differs from the model");
      if (fifo.size() > OUT_FIFO_DEPTH) error("fill above the FIFO depth");
      if (beat_valid && advance && !flush && fifo.size() >= OUT_FIFO_DEPTH) begin
        error("beat written to a full FIFO");
      end
      if (beat_taken !== expect_taken) error("beat_taken differs from the model");
      if (vec_job_done !== expect_done) error("vec_job_done differs from the model");
      if (vec_busy !== (flight != 0)) error("vec_busy differs from the model");
      if (!advance) frozen_cycles++;
      if (flush && !advance_lead && advance) flush_window_cycles++;
      if (flush && !advance) flush_frozen_cycles++;
      if (fifo.size() > max_level) max_level = fifo.size();

      handshake = m_axis_llr_tvalid && m_axis_llr_tready;
      expect_taken = handshake;
      expect_done = handshake && fifo.size() != 0 && fifo[0].last;
      if (handshake) begin
        if (fifo.size() == 0) begin
          error("beat taken from an empty model");
        end else if (m_axis_llr_tdata !== fifo[0].llr || m_axis_llr_tuser !== fifo[0].user ||
                     m_axis_llr_tlast !== fifo[0].last) begin
          error("beat content or order");
        end
        taken++;
        flight--;
        if (fifo.size() != 0) void'(fifo.pop_front());
      end
      if (vec_accept) begin
        flight++;
        waiting++;
      end

      // A flush keeps only a presented beat that was not taken
      if (flush) begin
        if (fifo.size() != 0 && !handshake) begin
          beat = fifo[0];
          dropped += fifo.size() - 1;
          fifo.delete();
          fifo.push_back(beat);
          kept++;
        end else begin
          dropped += fifo.size();
          fifo.delete();
        end
        flight  = fifo.size();
        waiting = 0;
      end else if (beat_valid && advance) begin
        fifo.push_back('{llr: beat_llr, user: beat_user, last: beat_last});
        written++;
        waiting--;
      end

      // Back end register, frozen while advance is low
      if (cycle % 400 == 0 && fixed_mode < 0) mode = $urandom_range(3);
      if (flush) begin
        beat_valid <= 1'b0;
      end else if (advance || !beat_valid) begin
        if (waiting > 0 && $urandom_range(99) < 70) begin
          beat = new_beat(serial);
          serial++;
          beat_valid <= 1'b1;
          beat_llr   <= beat.llr;
          beat_user  <= beat.user;
          beat_last  <= beat.last;
        end else begin
          beat_valid <= 1'b0;
        end
      end
      vec_accept <= !flush && advance && flight < MAX_FLIGHT && ($urandom_range(99) < 40);
      if (mode == 4) begin
        toggle_left--;
        if (toggle_left == 0) begin
          m_axis_llr_tready <= !m_axis_llr_tready;
          toggle_left = m_axis_llr_tready ? $urandom_range(2, 1) : 1;
        end
      end else begin
        m_axis_llr_tready <= random_ready(mode);
      end

      // Flush while a beat is presented, now and then
      if (flush) begin
        flush <= ($urandom_range(1) == 0);
      end else if (m_axis_llr_tvalid && $urandom_range(499) == 0) begin
        flush <= 1'b1;
        flushes++;
      end
    end

    $display("outbuf: %0d written, %0d taken, %0d kept and %0d dropped by %0d flushes", written,
             taken, kept, dropped, flushes);
    $display("outbuf: %0d frozen cycles, highest level %0d", frozen_cycles, max_level);
    $display("outbuf: %0d flush cycles with the lead low and the leaf high, %0d with the leaf low",
             flush_window_cycles, flush_frozen_cycles);
    // With a pop in every three cycles the toggling run tops out one beat below the depth
    if (fixed_mode == 4) required_level = OUT_FIFO_DEPTH - 1;
    if (kept == 0 || dropped == 0 || frozen_cycles == 0 || max_level != required_level ||
        flush_window_cycles == 0 || flush_frozen_cycles == 0) begin
      error("a feature was not exercised");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

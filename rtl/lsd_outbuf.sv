// Output buffer of the LLR beats and the advance signal of the vector path
//
// The back end writes one beat per vector into an eight-beat FIFO, and the head is presented on
// m_axis_llr from the cycle after the write. The lead register drops while the FIFO holds six
// beats or more, and the distribution tree brings that to every register of the vector path two
// cycles later, our own push included. At most two more beats arrive in that time, so no beat is
// ever written to a full FIFO. We also count the vectors between acceptance and their taken beat
// for the busy status.
module lsd_outbuf
  import lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Beats from the back end
    input logic                  beat_valid,
    input logic [AXIS_OUT_W-1:0] beat_llr,
    input logic [LLR_USER_W-1:0] beat_user,
    input logic                  beat_last,

    output logic                     advance_lead,
    input  logic [OUTBUF_LEAVES-1:0] advance,

    // LLR stream
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [AXIS_OUT_W-1:0] m_axis_llr_tdata,
    output logic [LLR_USER_W-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    // Events and status
    input  logic vec_accept,
    output logic beat_taken,
    output logic vec_job_done,
    output logic vec_busy
);

  localparam int unsigned DEPTH = OUT_FIFO_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned FLIGHT_W = 8;

  typedef struct packed {
    logic                  last;
    logic [LLR_USER_W-1:0] user;
    logic [AXIS_OUT_W-1:0] llr;
  } beat_t;

  beat_t mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic valid_q;
  logic advance_lead_q;

  logic push;
  logic pop;
  logic keep;
  beat_t head;

  logic [FLIGHT_W-1:0] flight_q;
  logic beat_taken_q;
  logic job_done_q;

  assign push = beat_valid && advance[0] && !flush;
  assign pop  = valid_q && m_axis_llr_tready;

  // On flush only a presented beat that is not taken in this cycle stays
  assign keep = valid_q && !m_axis_llr_tready;

  always_comb begin
    if (flush) begin
      count_d = COUNT_W'(keep);
    end else begin
      count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      valid_q        <= 1'b0;
      advance_lead_q <= 1'b1;
    end else begin
      count_q        <= count_d;
      valid_q        <= count_d != '0;
      advance_lead_q <= count_d < COUNT_W'(ADVANCE_LIMIT);
      if (flush) begin
        wr_ptr_q <= rd_ptr_q + PTR_W'(keep);
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= '{last: beat_last, user: beat_user, llr: beat_llr};
    end
  end

  assign head = mem_q[rd_ptr_q];

  assign advance_lead = advance_lead_q;
  assign m_axis_llr_tvalid = valid_q;
  assign m_axis_llr_tdata = head.llr;
  assign m_axis_llr_tuser = head.user;
  // The FIFO rows have no reset, so tlast is masked by tvalid to be known from reset on
  assign m_axis_llr_tlast = valid_q && head.last;

  // Taken beats and vectors in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_taken_q <= 1'b0;
      job_done_q <= 1'b0;
      flight_q <= '0;
    end else begin
      beat_taken_q <= pop;
      job_done_q   <= pop && head.last;
      if (flush) begin
        flight_q <= FLIGHT_W'(keep);
      end else begin
        flight_q <= flight_q + FLIGHT_W'(vec_accept) - FLIGHT_W'(pop);
      end
    end
  end

  assign beat_taken = beat_taken_q;
  assign vec_job_done = job_done_q;
  assign vec_busy = flight_q != '0;

endmodule

// Per-codeword shortening, puncturing and repetition counts
//
// A request for codeword q gives, two cycles later, the lengths of the codeword's information and
// parity segments, whether it carries repeated LLRs and how many beats it takes. The entry's
// checks come with the same result, so a request for codeword 0 also tells whether the entry is
// refused. Each count is its base plus one for the first codewords, so no divider is needed. A
// restart drops the result of an older request that is still in flight.
module lsd_ldpc_rate_match
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned BEAT_W = 12,
    localparam int unsigned LANE_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                     framing_rate_restart,
    input logic                     framing_rate_request,
    input logic       [COUNT_W-1:0] framing_rate_index,
    // Counts of the request, and the open job's entry one cycle later. Neither reads the
    // early-termination enable.
    /* verilator lint_off UNUSEDSIGNAL */
    input job_entry_t               framing_rate_entry,
    input job_entry_t               framing_rate_job,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   rate_framing_valid,
    output logic [BIT_INDEX_W-1:0] rate_framing_info_length,
    output logic [BIT_INDEX_W-1:0] rate_framing_parity_length,
    output logic                   rate_framing_repeat,
    output logic [     BEAT_W-1:0] rate_framing_beats,
    output logic [     LANE_W-1:0] rate_framing_last_lanes,
    output logic                   rate_framing_refused,
    output logic                   rate_framing_single
);

  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam int unsigned TOTAL_W = BEAT_W + 5;

  code_t code;
  logic [BIT_INDEX_W-1:0] info_bits;
  logic [BIT_INDEX_W-1:0] parity_bits;
  logic [TOTAL_W-1:0] total;

  logic valid_s1;
  logic [SUM_W-1:0] shorten_s1;
  logic [SUM_W-1:0] puncture_s1;
  logic [SUM_W-1:0] repeat_s1;

  // Stage 1: counts of this codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= framing_rate_request && !flush;
  end

  always_ff @(posedge clk) begin
    if (framing_rate_request) begin
      shorten_s1 <= SUM_W'(framing_rate_entry.shorten_base) +
          SUM_W'(framing_rate_index < framing_rate_entry.shorten_extra);
      puncture_s1 <= SUM_W'(framing_rate_entry.puncture_base) +
          SUM_W'(framing_rate_index < framing_rate_entry.puncture_extra);
      repeat_s1 <= SUM_W'(framing_rate_entry.repeat_base) +
          SUM_W'(framing_rate_index < framing_rate_entry.repeat_extra);
    end
  end

  // Stage 2: segment lengths, beats and the entry checks
  assign code = '{length: framing_rate_job.length, rate: framing_rate_job.rate};
  assign info_bits = BIT_INDEX_W'(code_k(code));
  assign parity_bits = BIT_INDEX_W'(code_n(code) - code_k(code));
  assign total = TOTAL_W'(code_n(
      code
  )) + TOTAL_W'(repeat_s1) - (TOTAL_W'(shorten_s1) + TOTAL_W'(puncture_s1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_framing_valid <= 1'b0;
    else rate_framing_valid <= valid_s1 && !flush && !framing_rate_restart;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rate_framing_info_length <= info_bits - BIT_INDEX_W'(shorten_s1);
      rate_framing_parity_length <= parity_bits - BIT_INDEX_W'(puncture_s1);
      rate_framing_repeat <= repeat_s1 != '0;
      rate_framing_beats <= BEAT_W'(total >> 5) + BEAT_W'(total[4:0] != '0);
      rate_framing_last_lanes <= (total[4:0] == '0) ? LANE_W'(32) : LANE_W'(total[4:0]);
      rate_framing_single <= total <= TOTAL_W'(32);
      rate_framing_refused <= (framing_rate_job.length == LENGTH_RESERVED) ||
          (framing_rate_job.codewords == '0) || (framing_rate_job.limit == '0) ||
          (shorten_s1 >= SUM_W'(info_bits)) || (puncture_s1 > SUM_W'(parity_bits)) ||
          ((puncture_s1 != '0) && (repeat_s1 != '0));
    end
  end

endmodule

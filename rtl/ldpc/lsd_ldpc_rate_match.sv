// Job checks and codeword lengths of one job table entry, in two stages beside the beat pipeline
//
// The first stage takes the entry of a job's first beat and gives the base lengths and the
// entry checks. The second gives the transmitted and received lengths of every kind of codeword
// in the job, with and without the one extra shortened, punctured or repeated bit, so the framing
// only selects among them when a codeword starts. Each stage loads only when the first beat moves
// into it, and holds the open job's values for its later beats.
module lsd_ldpc_rate_match
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned TOTAL_W  = COUNT_W + 1,
    localparam int unsigned LENGTH_W = BIT_INDEX_W + 1
) (
    input logic clk,

    input logic       framing_rate_load_s1,
    input job_entry_t framing_rate_entry_s0,
    input logic       framing_rate_load_s2,

    output job_entry_t                                      rate_framing_entry_s2,
    output logic                                            rate_framing_refused_s2,
    output logic       [1:0][BIT_INDEX_W-1:0]               rate_framing_info_s2,
    output logic       [1:0][BIT_INDEX_W-1:0]               rate_framing_parity_s2,
    output logic       [1:0][            1:0][LENGTH_W-1:0] rate_framing_pass_s2,
    output logic       [1:0][            2:0][ TOTAL_W-1:0] rate_framing_total_s2,
    output logic       [1:0][            2:0]               rate_framing_single_s2,
    output logic       [1:0][            2:0]               rate_framing_double_s2
);

  localparam int unsigned WIDE_W = TOTAL_W + 1;

  code_t code;
  logic [BIT_INDEX_W-1:0] info_bits;
  logic [BIT_INDEX_W-1:0] parity_bits;
  logic [COUNT_W:0] shorten_max;
  logic [COUNT_W:0] puncture_max;
  logic [COUNT_W:0] repeat_max;

  // Stage 1
  job_entry_t entry_s1;
  logic refused_s1;
  logic [BIT_INDEX_W-1:0] info_s1;
  logic [BIT_INDEX_W-1:0] parity_s1;
  logic [WIDE_W-1:0] total_s1;

  // Stage 2 sums
  logic [1:0][WIDE_W-1:0] total_base;

  assign code = '{length: framing_rate_entry_s0.length, rate: framing_rate_entry_s0.rate};
  assign info_bits = BIT_INDEX_W'(code_k(code));
  assign parity_bits = BIT_INDEX_W'(code_n(code) - code_k(code));
  assign shorten_max = (COUNT_W + 1)'(framing_rate_entry_s0.shorten_base) +
      (COUNT_W + 1)'(framing_rate_entry_s0.shorten_extra != '0);
  assign puncture_max = (COUNT_W + 1)'(framing_rate_entry_s0.puncture_base) +
      (COUNT_W + 1)'(framing_rate_entry_s0.puncture_extra != '0);
  assign repeat_max = (COUNT_W + 1)'(framing_rate_entry_s0.repeat_base) +
      (COUNT_W + 1)'(framing_rate_entry_s0.repeat_extra != '0);

  // Base lengths and the entry checks. Lengths of a refused entry are never used.
  always_ff @(posedge clk) begin
    if (framing_rate_load_s1) begin
      entry_s1 <= framing_rate_entry_s0;
      refused_s1 <= (framing_rate_entry_s0.length == LENGTH_RESERVED) ||
          (framing_rate_entry_s0.codewords == '0) || (framing_rate_entry_s0.limit == '0) ||
          (shorten_max >= (COUNT_W + 1)'(info_bits)) ||
          (puncture_max > (COUNT_W + 1)'(parity_bits)) ||
          ((puncture_max != '0) && (repeat_max != '0));
      info_s1 <= info_bits - BIT_INDEX_W'(framing_rate_entry_s0.shorten_base);
      parity_s1 <= parity_bits - BIT_INDEX_W'(framing_rate_entry_s0.puncture_base);
      total_s1 <= WIDE_W'(code_n(
          code
      )) + WIDE_W'(framing_rate_entry_s0.repeat_base) - WIDE_W
          '(framing_rate_entry_s0.shorten_base) - WIDE_W'(framing_rate_entry_s0.puncture_base);
    end
  end

  // Codeword kinds: index 0 of the first dimension is without the extra shortened bit, 1 with it.
  // The second is none, the extra punctured bit, or the extra repeated bit. An accepted entry
  // never has both puncturing and repetition.
  for (genvar a = 0; a < 2; a++) begin : g_base
    assign total_base[a] = total_s1 - WIDE_W'(a);
  end

  always_ff @(posedge clk) begin
    if (framing_rate_load_s2) begin
      rate_framing_entry_s2   <= entry_s1;
      rate_framing_refused_s2 <= refused_s1;
      for (int unsigned a = 0; a < 2; a++) begin
        rate_framing_info_s2[a]   <= info_s1 - BIT_INDEX_W'(a);
        rate_framing_parity_s2[a] <= parity_s1 - BIT_INDEX_W'(a);
        for (int unsigned p = 0; p < 2; p++) begin
          rate_framing_pass_s2[a][p] <= LENGTH_W'(info_s1) + LENGTH_W'(parity_s1) -
              LENGTH_W'(a) - LENGTH_W'(p);
        end
        rate_framing_total_s2[a][0]  <= TOTAL_W'(total_base[a]);
        rate_framing_total_s2[a][1]  <= TOTAL_W'(total_base[a] - WIDE_W'(1));
        rate_framing_total_s2[a][2]  <= TOTAL_W'(total_base[a] + WIDE_W'(1));
        rate_framing_single_s2[a][0] <= total_base[a] <= WIDE_W'(IN_LANES);
        rate_framing_single_s2[a][1] <= total_base[a] <= WIDE_W'(IN_LANES + 1);
        rate_framing_single_s2[a][2] <= total_base[a] < WIDE_W'(IN_LANES);
        rate_framing_double_s2[a][0] <= total_base[a] <= WIDE_W'(2 * IN_LANES);
        rate_framing_double_s2[a][1] <= total_base[a] <= WIDE_W'(2 * IN_LANES + 1);
        rate_framing_double_s2[a][2] <= total_base[a] < WIDE_W'(2 * IN_LANES);
      end
    end
  end

endmodule

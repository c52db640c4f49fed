// Trace-back of one candidate list. We split every label into the PAM index of each real row,
// form the sum of the squared symbols for the bias and the Gray bits of each dimension, and move
// the bits from sorted columns to the original streams. The bias product is registered on its own,
// and the corrected metrics of all candidates come out together three cycles after the input.
module lsd_traceback
  import lsd_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         advance,
    input  logic                                                         flush,
    input  logic                                                         be_trace_valid_s0,
    input  lsd_cand_list_t                                               be_trace_list_s0,
    input  lsd_side_t                                                    be_trace_side_s0,
    output logic                                                         trace_llr_valid_s3,
    output lsd_side_t                                                    trace_llr_side_s3,
    output logic           [ MAX_K-1:0]                                  trace_llr_member_s3,
    output logic           [ MAX_K-1:0][        METRIC_W-1:0]            trace_llr_metric_s3,
    output logic           [MAX_NT-1:0][LANES_PER_STREAM-1:0][MAX_K-1:0] trace_llr_bit_s3
);

  // Labels may carry any index, not only those below M, so the widths cover index 15 of QPSK
  localparam int unsigned SQUARE_W = 10;
  localparam int unsigned SQUARE_SUM_W = SQUARE_W + 3;
  localparam int unsigned BIAS_W = BETA_W + SQUARE_SUM_W;

  typedef logic [MAX_NT-1:0][LANES_PER_STREAM-1:0][MAX_K-1:0] stream_bits_t;
  typedef logic [MAX_LEVELS-1:0][IDX_W-1:0] row_index_t;

  // Squares of the odd numbers 2h + 1, a constant table
  function automatic logic [MAX_PAM-1:0][SQUARE_W-1:0] odd_squares();
    logic [MAX_PAM-1:0][SQUARE_W-1:0] table_out;
    for (int unsigned h = 0; h < MAX_PAM; h++) begin
      table_out[h] = SQUARE_W'((2 * h + 1) * (2 * h + 1));
    end
    return table_out;
  endfunction

  localparam logic [MAX_PAM-1:0][SQUARE_W-1:0] ODD_SQUARE = odd_squares();

  // The dispatcher's valid bit qualifies the list, so the list's own flag is not needed here
  logic unused_list_valid;
  assign unused_list_valid = be_trace_list_s0.valid;

  // Split labels
  lsd_cand_t [MAX_K-1:0] cand_s0;
  logic [MAX_K-1:0] member_s0;
  int unsigned label_shift_s0;
  row_index_t [MAX_K-1:0] index_s0;
  logic [MAX_LEVELS-1:0] row_used_s0;

  always_comb begin
    for (int unsigned i = 0; i < MAX_K; i++) begin
      cand_s0[i]   = lsd_cand_t'(be_trace_list_s0.cand[i]);
      member_s0[i] = 4'(i) < be_trace_list_s0.count;
    end

    // Level l sits in nibble 8 - l, and row u is level 2 Nt - u, so shifting by 8 - 2 Nt nibbles
    // puts row u in nibble u.
    label_shift_s0 = IDX_W * (MAX_LEVELS - 2 * 32'(be_trace_side_s0.nt));
    for (int unsigned i = 0; i < MAX_K; i++) begin
      index_s0[i] = row_index_t'(cand_s0[i].label >> label_shift_s0);
    end

    for (int unsigned u = 0; u < MAX_LEVELS; u++) begin
      row_used_s0[u] = u < 2 * 32'(be_trace_side_s0.nt);
    end
  end

  // Sum of squared symbols
  // |s| = |2x - (M - 1)| is the odd number 2h + 1 with h the distance of x from the middle pair.
  logic [IDX_W-1:0] half_points_s0;
  logic [MAX_K-1:0][MAX_LEVELS-1:0][SQUARE_SUM_W-1:0] square_s0;
  logic [MAX_K-1:0][SQUARE_SUM_W-1:0] square_sum_s0;

  always_comb begin
    half_points_s0 = IDX_W'(pam_points(be_trace_side_s0.modulation) >> 1);
    for (int unsigned i = 0; i < MAX_K; i++) begin
      for (int unsigned u = 0; u < MAX_LEVELS; u++) begin
        logic [IDX_W-1:0] index;
        logic [IDX_W-1:0] half_index;
        index = index_s0[i][u];
        half_index = (index >= half_points_s0) ? index - half_points_s0
                                                 : half_points_s0 - IDX_W'(1'b1) - index;
        square_s0[i][u] = row_used_s0[u] ? SQUARE_SUM_W'(ODD_SQUARE[half_index]) : '0;
      end
      square_sum_s0[i] = ((square_s0[i][0] + square_s0[i][1]) + (square_s0[i][2] + square_s0[i][3]))
          + ((square_s0[i][4] + square_s0[i][5]) + (square_s0[i][6] + square_s0[i][7]));
    end
  end

  // Gray bits per sorted column
  logic [MAX_NT-1:0][LANES_PER_STREAM-1:0][MAX_K-1:0] sorted_bit_s0;

  always_comb begin
    int unsigned width;
    width = bits_per_dim(be_trace_side_s0.modulation);
    sorted_bit_s0 = '0;
    for (int unsigned k = 0; k < MAX_NT; k++) begin
      for (int unsigned i = 0; i < MAX_K; i++) begin
        logic [IDX_W-1:0] gray_i;
        logic [IDX_W-1:0] gray_q;
        gray_i = index_s0[i][2*k] ^ (index_s0[i][2*k] >> 1);
        gray_q = index_s0[i][2*k+1] ^ (index_s0[i][2*k+1] >> 1);
        for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
          if (q < width) begin
            sorted_bit_s0[k][q][i] = gray_i[2'(width-1-q)];
          end else if (q < 2 * width) begin
            sorted_bit_s0[k][q][i] = gray_q[2'(2*width-1-q)];
          end
        end
      end
    end
  end

  // Sorted columns to original streams
  stream_bits_t stream_bit_s0;

  always_comb begin
    stream_bit_s0 = '0;
    for (int unsigned k = 0; k < MAX_NT; k++) begin
      if (k < 32'(be_trace_side_s0.nt)) begin
        stream_bit_s0[be_trace_side_s0.perm[k]] = sorted_bit_s0[k];
      end
    end
  end

  // Stage 1
  logic valid_s1;
  lsd_side_t side_s1;
  logic [MAX_K-1:0] member_s1;
  logic [MAX_K-1:0][PED_W-1:0] ped_s1;
  logic [MAX_K-1:0][SQUARE_SUM_W-1:0] square_sum_s1;
  stream_bits_t stream_bit_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= be_trace_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && be_trace_valid_s0) begin
      side_s1       <= be_trace_side_s0;
      member_s1     <= member_s0;
      square_sum_s1 <= square_sum_s0;
      stream_bit_s1 <= stream_bit_s0;
      for (int unsigned i = 0; i < MAX_K; i++) begin
        ped_s1[i] <= cand_s0[i].ped;
      end
    end
  end

  // Bias product
  logic [MAX_K-1:0][BIAS_W-1:0] bias_s1;

  always_comb begin
    for (int unsigned i = 0; i < MAX_K; i++) begin
      bias_s1[i] = BIAS_W'(side_s1.beta) * BIAS_W'(square_sum_s1[i]);
    end
  end

  // Stage 2
  logic valid_s2;
  lsd_side_t side_s2;
  logic [MAX_K-1:0] member_s2;
  logic [MAX_K-1:0][PED_W-1:0] ped_s2;
  logic [MAX_K-1:0][BIAS_W-1:0] bias_s2;
  stream_bits_t stream_bit_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      side_s2       <= side_s1;
      member_s2     <= member_s1;
      ped_s2        <= ped_s1;
      bias_s2       <= bias_s1;
      stream_bit_s2 <= stream_bit_s1;
    end
  end

  // Bias removal
  // PED < 2^38 and beta * sum s^2 < 2^37, so the signed difference fits METRIC_W = 39 bits.
  logic [MAX_K-1:0][METRIC_W-1:0] metric_s2;

  always_comb begin
    for (int unsigned i = 0; i < MAX_K; i++) begin
      metric_s2[i] = METRIC_W'(ped_s2[i]) - METRIC_W'(bias_s2[i]);
    end
  end

  // Stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_llr_valid_s3 <= 1'b0;
    end else if (flush) begin
      trace_llr_valid_s3 <= 1'b0;
    end else if (advance) begin
      trace_llr_valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      trace_llr_side_s3   <= side_s2;
      trace_llr_member_s3 <= member_s2;
      trace_llr_metric_s3 <= metric_s2;
      trace_llr_bit_s3    <= stream_bit_s2;
    end
  end

endmodule

// Max-log LLR unit. When a trace-back result arrives we compare every pair of corrected metrics
// once, and then take one stream (eight lanes) per cycle. For each lane and bit value the smallest
// metric is picked with one-hot selects driven by the pair comparisons, and the difference is
// scaled by the inverse noise variance, rounded, saturated and written into the beat register.
module lsd_llr
  import lsd_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        advance,
    input  logic                                                        flush,
    input  logic                                                        trace_llr_valid_s3,
    input  lsd_side_t                                                   trace_llr_side_s3,
    input  logic      [     MAX_K-1:0]                                  trace_llr_member_s3,
    input  logic      [     MAX_K-1:0][        METRIC_W-1:0]            trace_llr_metric_s3,
    input  logic      [    MAX_NT-1:0][LANES_PER_STREAM-1:0][MAX_K-1:0] trace_llr_bit_s3,
    output logic                                                        beat_valid,
    output logic      [AXIS_OUT_W-1:0]                                  beat_llr,
    output logic      [LLR_USER_W-1:0]                                  beat_user,
    output logic                                                        beat_last
);

  localparam int unsigned STREAM_W = $clog2(MAX_NT);
  localparam int unsigned DIFF_W = METRIC_W + 1;
  localparam int unsigned LOW_W = DIFF_W / 2;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = LOW_W + INV_NV_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + INV_NV_W;
  localparam int unsigned PRODUCT_W = DIFF_W + INV_NV_W;
  localparam int unsigned MIN_HIGH_W = METRIC_W - LOW_W;
  localparam int unsigned HALF_W = 10;
  localparam int unsigned SIDES = 2;

  // rnd(x, 24 + shift) is floor((floor(x / 2^(23 + shift)) + 1) / 2)
  localparam int unsigned ROUND_BASE = 23;
  localparam int signed LLR_MAX = 127;

  typedef struct packed {
    logic [STREAM_W-1:0]         stream;
    logic                        first;
    logic                        last;
    logic [LANES_PER_STREAM-1:0] lane_used;
    logic                        error;
    logic [3:0]                  llr_shift;
    logic [CLIP_W-1:0]           llr_clip;
    logic [SUB_W-1:0]            subcarrier;
    logic                        vector_last;
  } stream_info_t;

  typedef struct packed {
    logic [HIGH_W-1:0]        high;
    logic [LOW_PRODUCT_W-1:0] low_product;
    logic                     low_nonzero;
  } split_diff_t;

  // Fields for the trace-back only
  logic unused_side;
  assign unused_side = ^{trace_llr_side_s3.beta, trace_llr_side_s3.perm};

  // Stream sequence
  logic stream_busy;
  logic [STREAM_W-1:0] stream_next;
  logic stream_active_s3;
  logic [STREAM_W-1:0] stream_index_s3;
  logic stream_last_s3;

  always_comb begin
    stream_active_s3 = trace_llr_valid_s3 || stream_busy;
    stream_index_s3  = trace_llr_valid_s3 ? '0 : stream_next;
    stream_last_s3   = 32'(stream_index_s3) + 1 >= 32'(trace_llr_side_s3.nt);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_busy <= 1'b0;
      stream_next <= '0;
    end else if (flush) begin
      stream_busy <= 1'b0;
      stream_next <= '0;
    end else if (advance && stream_active_s3) begin
      stream_busy <= !stream_last_s3;
      stream_next <= stream_index_s3 + STREAM_W'(1'b1);
    end
  end

  stream_info_t info_s3;

  always_comb begin
    int unsigned width;
    width = bits_per_dim(trace_llr_side_s3.modulation);
    info_s3.stream = stream_index_s3;
    info_s3.first = trace_llr_valid_s3;
    info_s3.last = stream_last_s3;
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      info_s3.lane_used[q] = q < 2 * width;
    end
    info_s3.error = trace_llr_side_s3.error;
    info_s3.llr_shift = trace_llr_side_s3.llr_shift;
    info_s3.llr_clip = trace_llr_side_s3.llr_clip;
    info_s3.subcarrier = trace_llr_side_s3.subcarrier;
    info_s3.vector_last = trace_llr_side_s3.last;
  end

  // Pair comparisons
  // ahead[i][j] means candidate i wins over candidate j. Equal metrics go to the lower index, so
  // exactly one member of any nonempty set wins over all the others.
  logic [MAX_K-1:0][MAX_K-1:0] ahead_s3;

  always_comb begin
    ahead_s3 = '0;
    for (int unsigned i = 0; i < MAX_K; i++) begin
      for (int unsigned j = i + 1; j < MAX_K; j++) begin
        ahead_s3[i][j] = $signed(trace_llr_metric_s3[i]) <= $signed(trace_llr_metric_s3[j]);
        ahead_s3[j][i] = !ahead_s3[i][j];
      end
    end
  end

  // Stage 4, vector part loaded once per vector
  logic [MAX_K-1:0][MAX_K-1:0] ahead_s4;
  logic [MAX_K-1:0] member_s4;
  logic [MAX_K-1:0][METRIC_W-1:0] metric_s4;

  always_ff @(posedge clk) begin
    if (advance && trace_llr_valid_s3) begin
      ahead_s4  <= ahead_s3;
      member_s4 <= trace_llr_member_s3;
      metric_s4 <= trace_llr_metric_s3;
    end
  end

  // Stage 4, stream part
  logic stream_valid_s4;
  stream_info_t info_s4;
  logic [INV_NV_W-1:0] inv_nv_s4;
  logic [LANES_PER_STREAM-1:0][MAX_K-1:0] bit_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_s4 <= 1'b0;
    end else if (flush) begin
      stream_valid_s4 <= 1'b0;
    end else if (advance) begin
      stream_valid_s4 <= stream_active_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stream_active_s3) begin
      info_s4 <= info_s3;
      inv_nv_s4 <= trace_llr_side_s3.inv_nv;
      bit_s4 <= trace_llr_bit_s3[stream_index_s3];
    end
  end

  // Minimum per lane and bit value
  logic [LANES_PER_STREAM-1:0][SIDES-1:0][MAX_K-1:0] side_member_s4;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0][MAX_K-1:0] side_win_s4;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0][METRIC_W-1:0] side_min_s4;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0] side_found_s4;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      for (int unsigned b = 0; b < SIDES; b++) begin
        for (int unsigned i = 0; i < MAX_K; i++) begin
          side_member_s4[q][b][i] = member_s4[i] && (bit_s4[q][i] == 1'(b));
        end

        for (int unsigned i = 0; i < MAX_K; i++) begin
          side_win_s4[q][b][i] = side_member_s4[q][b][i];
          for (int unsigned j = 0; j < MAX_K; j++) begin
            if (j != i && side_member_s4[q][b][j] && !ahead_s4[i][j]) begin
              side_win_s4[q][b][i] = 1'b0;
            end
          end
        end

        side_min_s4[q][b] = '0;
        for (int unsigned i = 0; i < MAX_K; i++) begin
          if (side_win_s4[q][b][i]) begin
            side_min_s4[q][b] |= metric_s4[i];
          end
        end
        side_found_s4[q][b] = |side_member_s4[q][b];
      end
    end
  end

  // Low half of the difference
  // The 41-bit difference is split at bit LOW_W. The low half and its borrow are formed here,
  // after the one-hot selects, and the high half takes the borrow in the next stage.
  logic [LANES_PER_STREAM-1:0][LOW_W:0] low_diff_s4;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0][MIN_HIGH_W-1:0] min_high_s4;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      low_diff_s4[q] = {1'b0, side_min_s4[q][1][LOW_W-1:0]} - {1'b0, side_min_s4[q][0][LOW_W-1:0]};
      for (int unsigned b = 0; b < SIDES; b++) begin
        min_high_s4[q][b] = side_min_s4[q][b][METRIC_W-1:LOW_W];
      end
    end
  end

  // Stage 5
  logic valid_s5;
  stream_info_t info_s5;
  logic [INV_NV_W-1:0] inv_nv_s5;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0][MIN_HIGH_W-1:0] min_high_s5;
  logic [LANES_PER_STREAM-1:0][LOW_W:0] low_diff_s5;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0] found_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else if (flush) begin
      valid_s5 <= 1'b0;
    end else if (advance) begin
      valid_s5 <= stream_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stream_valid_s4) begin
      info_s5 <= info_s4;
      inv_nv_s5 <= inv_nv_s4;
      min_high_s5 <= min_high_s4;
      low_diff_s5 <= low_diff_s4;
      found_s5 <= side_found_s4;
    end
  end

  // High half of the difference and low partial product
  // The low partial product needs only the low half, so it is formed here and the next stage
  // holds the high multiply alone.
  split_diff_t [LANES_PER_STREAM-1:0] diff_s5;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      logic [HIGH_W-1:0] borrow;
      borrow = HIGH_W'(low_diff_s5[q][LOW_W]);
      diff_s5[q].high = HIGH_W'($signed(min_high_s5[q][1])) - HIGH_W'($signed(min_high_s5[q][0])) -
          borrow;
      diff_s5[q].low_product = LOW_PRODUCT_W'(low_diff_s5[q][LOW_W-1:0]) *
          LOW_PRODUCT_W'(inv_nv_s5);
      diff_s5[q].low_nonzero = |low_diff_s5[q][LOW_W-1:0];
    end
  end

  // Stage 6
  logic valid_s6;
  stream_info_t info_s6;
  logic [INV_NV_W-1:0] inv_nv_s6;
  split_diff_t [LANES_PER_STREAM-1:0] diff_s6;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0] found_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else if (flush) begin
      valid_s6 <= 1'b0;
    end else if (advance) begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s5) begin
      info_s6   <= info_s5;
      inv_nv_s6 <= inv_nv_s5;
      diff_s6   <= diff_s5;
      found_s6  <= found_s5;
    end
  end

  // Scaling, high partial product
  // The 41 x 16 product is split at bit LOW_W of the difference, so each half is about a 20 x 16
  // multiply in a stage of its own, and the partial products are added in the next stage.
  logic [LANES_PER_STREAM-1:0][ LOW_PRODUCT_W-1:0] low_product_s6;
  logic [LANES_PER_STREAM-1:0][HIGH_PRODUCT_W-1:0] high_product_s6;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      logic signed [HIGH_W-1:0] high_part;
      logic signed [HIGH_W-1:0] scale;
      logic signed [HIGH_PRODUCT_W-1:0] high_product;
      high_part = $signed(diff_s6[q].high);
      scale = $signed(HIGH_W'(inv_nv_s6));
      high_product = high_part * scale;
      low_product_s6[q] = diff_s6[q].low_product;
      high_product_s6[q] = $unsigned(high_product);
    end
  end

  // Sign of the difference
  // The scaled difference can round to zero while the metrics differ. We keep the side that won
  // here, next to the multiply, so the last stage only has to test for zero and pick +1 or -1.
  logic [LANES_PER_STREAM-1:0] zero_ahead_s6;
  logic [LANES_PER_STREAM-1:0] one_ahead_s6;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      one_ahead_s6[q] = diff_s6[q].high[HIGH_W-1];
      zero_ahead_s6[q] = !diff_s6[q].high[HIGH_W-1] && (|diff_s6[q].high || diff_s6[q].low_nonzero);
    end
  end

  // Stage 7
  logic valid_s7;
  stream_info_t info_s7;
  logic [LANES_PER_STREAM-1:0][LOW_PRODUCT_W-1:0] low_product_s7;
  logic [LANES_PER_STREAM-1:0][HIGH_PRODUCT_W-1:0] high_product_s7;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0] found_s7;
  logic [LANES_PER_STREAM-1:0] zero_ahead_s7;
  logic [LANES_PER_STREAM-1:0] one_ahead_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else if (flush) begin
      valid_s7 <= 1'b0;
    end else if (advance) begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s6) begin
      info_s7         <= info_s6;
      low_product_s7  <= low_product_s6;
      high_product_s7 <= high_product_s6;
      found_s7        <= found_s6;
      zero_ahead_s7   <= zero_ahead_s6;
      one_ahead_s7    <= one_ahead_s6;
    end
  end

  // Partial product sum
  logic [LANES_PER_STREAM-1:0][PRODUCT_W-1:0] product_s7;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      product_s7[q] = {high_product_s7[q], LOW_W'(0)} + PRODUCT_W'(low_product_s7[q]);
    end
  end

  // Stage 8
  logic valid_s8;
  stream_info_t info_s8;
  logic [LANES_PER_STREAM-1:0][PRODUCT_W-1:0] product_s8;
  logic [LANES_PER_STREAM-1:0][SIDES-1:0] found_s8;
  logic [LANES_PER_STREAM-1:0] zero_ahead_s8;
  logic [LANES_PER_STREAM-1:0] one_ahead_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else if (flush) begin
      valid_s8 <= 1'b0;
    end else if (advance) begin
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s7) begin
      info_s8       <= info_s7;
      product_s8    <= product_s7;
      found_s8      <= found_s7;
      zero_ahead_s8 <= zero_ahead_s7;
      one_ahead_s8  <= one_ahead_s7;
    end
  end

  // Rounding, saturation and clip values
  // The shifted product is saturated to HALF_W bits before the rounding add, which keeps the add
  // narrow and gives the same clamped result.
  logic [LANES_PER_STREAM-1:0][LLR_W-1:0] llr_s8;

  always_comb begin
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      logic signed [PRODUCT_W-1:0] shifted;
      logic signed [HALF_W-1:0] half;
      logic signed [HALF_W:0] rounded;
      logic signed [LLR_W-1:0] value;

      shifted = $signed(product_s8[q]) >>> (ROUND_BASE + 32'(info_s8.llr_shift));
      if (shifted > PRODUCT_W'(2 ** (HALF_W - 1) - 1)) begin
        half = HALF_W'(2 ** (HALF_W - 1) - 1);
      end else if (shifted < -PRODUCT_W'(2 ** (HALF_W - 1))) begin
        half = HALF_W'(-2 ** (HALF_W - 1));
      end else begin
        half = HALF_W'(shifted);
      end

      rounded = ((HALF_W + 1)'(half) + (HALF_W + 1)'(1)) >>> 1;
      if (rounded > (HALF_W + 1)'(LLR_MAX)) begin
        value = LLR_W'(LLR_MAX);
      end else if (rounded < -(HALF_W + 1)'(LLR_MAX)) begin
        value = LLR_W'(-LLR_MAX);
      end else if (rounded != '0) begin
        value = LLR_W'(rounded);
      end else if (zero_ahead_s8[q]) begin
        value = LLR_W'(1);
      end else if (one_ahead_s8[q]) begin
        value = -LLR_W'(1);
      end else begin
        value = '0;
      end

      if (info_s8.error || !info_s8.lane_used[q]) begin
        llr_s8[q] = '0;
      end else if (!found_s8[q][1]) begin
        llr_s8[q] = LLR_W'(info_s8.llr_clip);
      end else if (!found_s8[q][0]) begin
        llr_s8[q] = -LLR_W'(info_s8.llr_clip);
      end else begin
        llr_s8[q] = $unsigned(value);
      end
    end
  end

  // Beat register
  // The first stream of a vector clears the lanes of the other streams, so lanes of streams from
  // Nt up read zero.
  logic [MAX_NT-1:0][LANES_PER_STREAM-1:0][LLR_W-1:0] beat_lane_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (flush) begin
      beat_valid <= 1'b0;
    end else if (advance) begin
      beat_valid <= valid_s8 && info_s8.last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s8) begin
      for (int unsigned t = 0; t < MAX_NT; t++) begin
        if (STREAM_W'(t) == info_s8.stream) begin
          beat_lane_s9[t] <= llr_s8;
        end else if (info_s8.first) begin
          beat_lane_s9[t] <= '0;
        end
      end
      beat_user <= {info_s8.error, info_s8.subcarrier};
      beat_last <= info_s8.vector_last;
    end
  end

  assign beat_llr = {beat_lane_s9};

endmodule

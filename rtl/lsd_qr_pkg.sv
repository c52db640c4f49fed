// Types and fixed schedule of the QR unit
package lsd_qr_pkg;

  import lsd_pkg::*;

  // Extended matrix rows: four channel rows and four noise rows
  localparam int unsigned QR_ROWS = 2 * MAX_NR;
  localparam int unsigned QR_STEPS = MAX_NT;

  // Working widths
  localparam int unsigned PROD_W = A_W + Q_W;
  localparam int unsigned ACC_W = PROD_W + 6;
  localparam int unsigned SQUARE_W = 2 * A_W;
  localparam int unsigned NORM_ACC_W = SQUARE_W + 4;
  localparam int unsigned NORM_SHIFT = 2 * A_FRAC - NORM_FRAC;
  localparam int unsigned WIDE_W = 56;
  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned HSUM_W = SQ_W + 4;

  // rsqrt returns w with 1 / sqrt(n) = w 2^(RSQRT_EXP - s), and A_q carries 16 fraction bits
  localparam int unsigned RSQRT_EXP = 8;
  localparam int unsigned STEP_A_FRAC = 16;

  // Offsets of the rsqrt pipeline and the column steps. An offset names the cycle of a multiply.
  // Its operands are registered in the cycle before, so a value rounded from a product of cycle t
  // is written in t + 1 and can enter another product in t + OPERAND_REUSE.
  localparam int unsigned RSQRT_LATENCY = 9;
  localparam int unsigned OPERAND_REUSE = 3;
  localparam int unsigned START_SPAN = RSQRT_LATENCY + OPERAND_REUSE + 3;
  localparam int unsigned STEP_COPY = RSQRT_LATENCY - 1;
  localparam int unsigned STEP_RSQRT = RSQRT_LATENCY;
  localparam int unsigned STEP_Q = STEP_RSQRT + 1;
  localparam int unsigned STEP_RKK = STEP_Q + OPERAND_REUSE;
  localparam int unsigned STEP_R = STEP_Q + OPERAND_REUSE;
  localparam int unsigned STEP_FINAL = STEP_RKK + 1;

  typedef struct packed {
    logic signed [A_W-1:0] im;
    logic signed [A_W-1:0] re;
  } lsd_qr_cplx_t;

  typedef struct packed {
    logic signed [Q_W-1:0] im;
    logic signed [Q_W-1:0] re;
  } lsd_qr_q_t;

  typedef struct packed {
    logic signed [R_W-1:0] im;
    logic signed [R_W-1:0] re;
  } lsd_qr_rs_t;

  // One column of the extended matrix with its scaled R entries from earlier steps
  typedef struct packed {
    logic                       active;
    logic [1:0]                 index;
    logic [NORM_W-1:0]          norm;
    lsd_qr_rs_t [QR_STEPS-2:0]  rcol;
    lsd_qr_cplx_t [QR_ROWS-1:0] a;
  } lsd_qr_col_t;

  // Matrix header and the store entry as filled in so far
  typedef struct packed {
    logic             bank;
    logic [SUB_W-1:0] subcarrier;
    lsd_mod_e         modulation;
    logic [2:0]       nr;
    logic [2:0]       nt;
    lsd_chan_entry_t  entry;
  } lsd_qr_bundle_t;

  typedef enum logic [1:0] {
    LANE_IDLE  = 2'd0,
    LANE_QPROD = 2'd1,
    LANE_RPROD = 2'd2,
    LANE_UPROD = 2'd3
  } lsd_qr_lane_op_e;

  typedef enum logic [1:0] {
    MISC_IDLE  = 2'd0,
    MISC_SQRT  = 2'd1,
    MISC_RKK   = 2'd2,
    MISC_SCALE = 2'd3
  } lsd_qr_misc_op_e;

  // Lanes of four multipliers per step, and the batches that cover one column. Every step with
  // columns left to update gets four lanes, which keeps the norm recompute off the latency.
  function automatic int unsigned step_remaining(input int unsigned k);
    return MAX_NT - 1 - k;
  endfunction

  function automatic int unsigned step_lanes(input int unsigned k);
    return (step_remaining(k) > 0) ? MAX_NT : 1;
  endfunction

  function automatic int unsigned step_batches(input int unsigned k);
    return (QR_ROWS + step_lanes(k) - 1) / step_lanes(k);
  endfunction

  function automatic int unsigned step_q_rows(input int unsigned k);
    return (step_remaining(k) > 0) ? QR_ROWS : MAX_NR;
  endfunction

  function automatic int unsigned step_q_batches(input int unsigned k);
    return (step_q_rows(k) + 2 * step_lanes(k) - 1) / (2 * step_lanes(k));
  endfunction

  // First update batch. It follows the last projection batch, and column 0's R must be back
  // from the accumulator.
  function automatic int unsigned step_update(input int unsigned k);
    int unsigned after_r;
    int unsigned first_r;
    after_r = STEP_R + step_remaining(k) * step_batches(k);
    first_r = STEP_R + step_batches(k) - 1 + OPERAND_REUSE;
    return (after_r > first_r) ? after_r : first_r;
  endfunction

  // Scaling of column c's R, from the first update batch on and once that R is back
  function automatic int unsigned step_scale(input int unsigned k, input int unsigned c);
    int unsigned in_order;
    int unsigned r_back;
    in_order = step_update(k) + c;
    r_back   = STEP_R + (c + 1) * step_batches(k) - 1 + OPERAND_REUSE;
    return (in_order > r_back) ? in_order : r_back;
  endfunction

  // A product, the updated entry, its square and the norm sum follow each update batch
  function automatic int unsigned step_span(input int unsigned k);
    return step_update(k) + step_remaining(k) * step_batches(k) + 3;
  endfunction

  function automatic int unsigned step_bundle(input int unsigned k);
    return (step_remaining(k) > 0) ? step_update(k) + 1 : STEP_FINAL;
  endfunction

  // Start offset of step k from the acceptance cycle. A step waits an extra cycle when its
  // rsqrt slot (start offset mod 16) is taken by the start stage or an earlier step.
  function automatic int unsigned step_start(input int unsigned k);
    int unsigned start;
    int unsigned taken;
    start = START_SPAN;
    taken = 1;
    for (int unsigned step = 0; step <= k; step++) begin
      if (step > 0) start = start + step_span(step - 1);
      while (taken[start%QR_STEP_CYCLES]) start++;
      taken[start%QR_STEP_CYCLES] = 1'b1;
    end
    return start;
  endfunction

  // Step k writes its outputs for one matrix from step_update(k) + 1 to its span. Step k + 1
  // copies them STEP_COPY cycles after its start, so that copy must come before step k writes
  // the next matrix.
  function automatic logic step_window_ok(input int unsigned k);
    int unsigned copy;
    copy = step_start(k + 1) - step_start(k) + STEP_COPY;
    return step_update(k) + 1 + QR_STEP_CYCLES >= copy;
  endfunction

  // Step k reads its working set up to the operands of its last update batch and its bundle
  // write, and copies the next matrix over it STEP_COPY cycles after the next start.
  function automatic logic step_hold_ok(input int unsigned k);
    int unsigned last_read;
    int unsigned last_update;
    last_read = step_bundle(k);
    if (step_remaining(k) > 0) begin
      last_update = step_update(k) + step_remaining(k) * step_batches(k) - 2;
      if (last_update > last_read) last_read = last_update;
    end
    return last_read <= STEP_COPY + QR_STEP_CYCLES;
  endfunction

  // Step 0 has the most columns left, so its span covers every token a step decodes
  localparam int unsigned STEP_TOKENS = step_span(0);
  localparam int unsigned QR_LATENCY = step_start(QR_STEPS - 1) + STEP_FINAL + 1;
  localparam int unsigned MARKER_LATENCY = QR_LATENCY - QR_STEP_CYCLES + 1;

  // Position of the off-diagonal entry (i, k) in the stored R
  function automatic int unsigned off_index(input int unsigned i, input int unsigned k);
    return i * (2 * MAX_NT - i - 1) / 2 + k - i - 1;
  endfunction

  // Saturation and rounding
  function automatic logic signed [A_W-1:0] sat_a(input logic signed [WIDE_W-1:0] x);
    if (x > WIDE_W'((1 << (A_W - 1)) - 1)) return A_W'((1 << (A_W - 1)) - 1);
    if (x < -WIDE_W'(1 << (A_W - 1))) return A_W'(1 << (A_W - 1));
    return x[A_W-1:0];
  endfunction

  function automatic logic signed [Q_W-1:0] sat_q(input logic signed [WIDE_W-1:0] x);
    if (x > WIDE_W'((1 << (Q_W - 1)) - 1)) return Q_W'((1 << (Q_W - 1)) - 1);
    if (x < -WIDE_W'(1 << (Q_W - 1))) return Q_W'(1 << (Q_W - 1));
    return x[Q_W-1:0];
  endfunction

  function automatic logic signed [QH_W-1:0] sat_qh(input logic signed [WIDE_W-1:0] x);
    if (x > WIDE_W'((1 << (QH_W - 1)) - 1)) return QH_W'((1 << (QH_W - 1)) - 1);
    if (x < -WIDE_W'(1 << (QH_W - 1))) return QH_W'(1 << (QH_W - 1));
    return x[QH_W-1:0];
  endfunction

  function automatic logic signed [WIDE_W-1:0] round_bit(input int unsigned shift);
    return WIDE_W'(1) <<< (shift - 1);
  endfunction

  function automatic logic signed [R_W-1:0] sat_r(input logic signed [WIDE_W-1:0] x);
    if (x > WIDE_W'((1 << (R_W - 1)) - 1)) return R_W'((1 << (R_W - 1)) - 1);
    if (x < -WIDE_W'(1 << (R_W - 1))) return R_W'(1 << (R_W - 1));
    return x[R_W-1:0];
  endfunction

  // R scaled by the constellation step
  localparam int unsigned SCALE_SHIFT = A_FRAC + STEP_A_FRAC - SEARCH_FRAC;

  function automatic logic signed [R_W-1:0] scale_r(input logic signed [PROD_W-1:0] product);
    return sat_r((WIDE_W'(product) + round_bit(SCALE_SHIFT)) >>> SCALE_SHIFT);
  endfunction

  // Stored Q^H part, negated for the imaginary part
  localparam int unsigned QH_SHIFT = Q_FRAC - QH_FRAC;

  function automatic logic signed [QH_W-1:0] round_qh(input logic signed [Q_W-1:0] q,
                                                      input logic negate);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (WIDE_W'(q) + round_bit(QH_SHIFT)) >>> QH_SHIFT;
    return sat_qh(negate ? -rounded : rounded);
  endfunction

endpackage

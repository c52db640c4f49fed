// Types and fixed schedule of the QR unit
package lsd_qr_pkg;

  import lsd_pkg::*;

  // Extended matrix rows: four channel rows and four noise rows
  localparam int unsigned QR_ROWS = 2 * MAX_NR;
  localparam int unsigned QR_STEPS = MAX_NT;

  // Working widths
  localparam int unsigned MUL_W = 18;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned WIDE_W = 56;
  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned HSUM_W = SQ_W + 4;

  // Offsets of the rsqrt pipeline and the column steps
  localparam int unsigned RSQRT_LATENCY = 10;
  localparam int unsigned START_SPAN = 14;
  localparam int unsigned STEP_COPY = 9;
  localparam int unsigned STEP_RSQRT = STEP_COPY + 1;
  localparam int unsigned STEP_Q = STEP_RSQRT;
  localparam int unsigned STEP_RKK = STEP_RSQRT + 2;
  localparam int unsigned STEP_R = STEP_RSQRT + 2;
  localparam int unsigned STEP_U = STEP_R + 6;
  localparam int unsigned STEP_BUNDLE = STEP_U + 1;
  localparam int unsigned STEP_FINAL = STEP_RKK + 2;
  localparam int unsigned STEP_TOKENS = 26;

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

  typedef enum logic [2:0] {
    MISC_IDLE   = 3'd0,
    MISC_SQRT   = 3'd1,
    MISC_RKK    = 3'd2,
    MISC_SQUARE = 3'd3,
    MISC_SCALE  = 3'd4
  } lsd_qr_misc_op_e;

  // Lanes of four multipliers per step, and the batches that cover one column
  function automatic int unsigned step_lanes(input int unsigned k);
    return MAX_NT - k;
  endfunction

  function automatic int unsigned step_batches(input int unsigned k);
    return (QR_ROWS + step_lanes(k) - 1) / step_lanes(k);
  endfunction

  function automatic int unsigned step_remaining(input int unsigned k);
    return MAX_NT - 1 - k;
  endfunction

  function automatic int unsigned step_q_rows(input int unsigned k);
    return (step_remaining(k) > 0) ? QR_ROWS : MAX_NR;
  endfunction

  function automatic int unsigned step_q_batches(input int unsigned k);
    return (step_q_rows(k) + 2 * step_lanes(k) - 1) / (2 * step_lanes(k));
  endfunction

  // Squares of column c's R entry, and the last cycle that writes a new norm
  function automatic int unsigned step_square(input int unsigned k, input int unsigned c);
    return STEP_R + 2 + step_batches(k) * (c + 1);
  endfunction

  function automatic int unsigned step_span(input int unsigned k);
    return step_square(k, step_remaining(k) - 1) + 2;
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

  // R scaled by the constellation step, rnd(x * A_q, 17) saturated to 16 bits
  function automatic logic signed [R_W-1:0] scale_r(input logic signed [PROD_W-1:0] product);
    logic signed [WIDE_W-1:0] sum;
    sum = WIDE_W'(product) + WIDE_W'(1 << 16);
    return sat_q(sum >>> 17);
  endfunction

  // Stored Q^H part, sat(rnd(q, 2), 14), negated for the imaginary part
  function automatic logic signed [QH_W-1:0] round_qh(input logic signed [Q_W-1:0] q,
                                                      input logic negate);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (WIDE_W'(q) + WIDE_W'(2)) >>> 2;
    return sat_qh(negate ? -rounded : rounded);
  endfunction

endpackage

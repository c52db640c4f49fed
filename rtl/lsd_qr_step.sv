// Column step K of the sorted QR. In its first cycle it picks the remaining column with the
// smallest norm and sends that norm to the shared rsqrt. A cycle before the answer it copies its
// input columns into a working set, so the previous step can write the next matrix meanwhile.
// When the rsqrt answers, its lanes of four multipliers form q, then the projections r of the
// remaining columns batch by batch, then the updated columns, whose entries two square
// multipliers per lane turn into the new norms. Two more multipliers handle R_kk and the scaling
// by A. Every multiplier takes its operands from registers loaded in the cycle before. Every
// operation sits at a fixed offset from the start, chosen so that no multiplier is used twice in
// the same cycle of the 16-cycle frame.
module lsd_qr_step
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
#(
    parameter int unsigned K = 0,
    localparam int unsigned SLOTS = MAX_NT - K,
    localparam int unsigned OUT_SLOTS = (K + 1 < MAX_NT) ? MAX_NT - 1 - K : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [  STEP_TOKENS-1:0] tok,
    input  lsd_qr_col_t    [        SLOTS-1:0] in_cols,
    input  lsd_qr_bundle_t                     in_bundle,
    output logic                               rsqrt_req_valid,
    output logic           [       NORM_W-1:0] rsqrt_req_norm,
    input  logic           [      RSQRT_W-1:0] rsqrt_w,
    input  logic           [RSQRT_SHIFT_W-1:0] rsqrt_shift,
    output lsd_qr_col_t    [    OUT_SLOTS-1:0] out_cols,
    output lsd_qr_bundle_t                     out_bundle
);

  localparam int unsigned REMAIN = step_remaining(K);
  localparam int unsigned LANES = step_lanes(K);
  localparam int unsigned BATCHES = step_batches(K);
  localparam int unsigned Q_ROWS = step_q_rows(K);
  localparam int unsigned Q_BATCHES = step_q_batches(K);
  localparam int unsigned STEP_U = step_update(K);
  localparam int unsigned R_SLOTS = (REMAIN > 0) ? REMAIN : 1;
  localparam int unsigned SCALE_W = 18;
  localparam int unsigned MISC_X_W = NORM_W + 1;
  localparam int unsigned MISC_Y_W = RSQRT_W + 2;
  localparam int unsigned MISC_PROD_W = MISC_X_W + MISC_Y_W;
  localparam int unsigned BATCH_W = 3;
  localparam int unsigned COL_W = 2;
  localparam int unsigned ROW_W = $clog2(QR_ROWS);
  localparam int unsigned T_BUNDLE = step_bundle(K);
  localparam int unsigned R_SHIFT = Q_FRAC;
  localparam int unsigned Q_SHIFT = A_FRAC + RSQRT_FRAC - Q_FRAC - RSQRT_EXP;
  localparam int unsigned RKK_SHIFT = NORM_FRAC + RSQRT_FRAC - A_FRAC - RSQRT_EXP;
  localparam logic signed [WIDE_W-1:0] ROUND_DOWN = WIDE_W'((1 << (R_SHIFT - 1)) - 1);

  // Pick
  logic [1:0] pick;
  logic [1:0] pick_q;
  logic [NORM_W-1:0] pick_norm_q;

  // All pairs are compared at once. A slot wins against a lower one only when strictly smaller.
  logic [SLOTS-1:0] wins;

  always_comb begin
    pick = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wins[slot] = in_cols[slot].active;
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if ((other != slot) && in_cols[other].active) begin
          if (other < slot) begin
            wins[slot] = wins[slot] && (in_cols[slot].norm < in_cols[other].norm);
          end else begin
            wins[slot] = wins[slot] && (in_cols[slot].norm <= in_cols[other].norm);
          end
        end
      end
      if (wins[slot]) pick = 2'(slot);
    end
  end

  // Slot and column indices clamped to their arrays. The schedule keeps them in range, and the
  // clamp lets synthesis see that too.
  function automatic logic [1:0] slot_index(input logic [1:0] slot);
    return (int'(slot) < SLOTS) ? slot : 2'(SLOTS - 1);
  endfunction

  function automatic logic [COL_W-1:0] rval_index(input logic [COL_W-1:0] col);
    return (int'(col) < R_SLOTS) ? col : COL_W'(R_SLOTS - 1);
  endfunction

  assign rsqrt_req_valid = tok[0];
  assign rsqrt_req_norm  = in_cols[slot_index(pick)].norm;

  always_ff @(posedge clk) begin
    if (tok[0]) begin
      pick_q      <= pick;
      pick_norm_q <= in_cols[slot_index(pick)].norm;
    end
  end

  // Working set
  lsd_qr_col_t    [ SLOTS-1:0] work_cols_q;
  lsd_qr_bundle_t              work_bundle_q;
  logic           [       1:0] work_pick_q;
  logic           [NORM_W-1:0] work_norm_q;

  always_ff @(posedge clk) begin
    if (tok[STEP_COPY]) begin
      work_cols_q   <= in_cols;
      work_bundle_q <= in_bundle;
      work_pick_q   <= pick_q;
      work_norm_q   <= pick_norm_q;
    end
  end

  // The step takes the index, entries and earlier R of the picked column, not its flag or norm
  /* verilator lint_off UNUSEDSIGNAL */
  lsd_qr_col_t picked_col;
  /* verilator lint_on UNUSEDSIGNAL */

  assign picked_col = work_cols_q[slot_index(work_pick_q)];

  // Input slot of remaining column c
  function automatic int unsigned source(input int unsigned c, input logic [1:0] picked);
    return (c >= int'(picked)) ? c + 1 : c;
  endfunction

  // rsqrt answer
  logic [      RSQRT_W-1:0] w_q;
  logic [RSQRT_SHIFT_W-1:0] shift_q;
  logic [      RSQRT_W-1:0] w_now;

  always_ff @(posedge clk) begin
    if (tok[STEP_RSQRT]) begin
      w_q     <= rsqrt_w;
      shift_q <= rsqrt_shift;
    end
  end

  assign w_now = tok[STEP_RSQRT] ? rsqrt_w : w_q;

  // Lane and misc schedule. We decode each operation a cycle ahead from the previous token and
  // register its operands in that cycle.
  lsd_qr_lane_op_e               lane_op_next;
  logic            [  COL_W-1:0] lane_col_next;
  logic            [        1:0] lane_slot_next;
  logic            [BATCH_W-1:0] lane_batch_next;
  logic            [        2:0] lane_claims;
  lsd_qr_misc_op_e               misc_op_next;
  logic            [  COL_W-1:0] misc_col_next;
  logic            [        2:0] misc_claims;

  always_comb begin
    lane_op_next    = LANE_IDLE;
    lane_col_next   = '0;
    lane_batch_next = '0;
    lane_claims     = '0;
    misc_op_next    = MISC_IDLE;
    misc_col_next   = '0;
    misc_claims     = '0;
    for (int unsigned t = 1; t < STEP_TOKENS; t++) begin
      if (tok[t-1] && (t >= STEP_Q) && (t < STEP_Q + Q_BATCHES)) begin
        lane_op_next    = LANE_QPROD;
        lane_batch_next = BATCH_W'(t - STEP_Q);
        lane_claims     = lane_claims + 1'b1;
      end
      if (tok[t-1] && (t >= STEP_R) && (t < STEP_R + REMAIN * BATCHES)) begin
        lane_op_next    = LANE_RPROD;
        lane_col_next   = COL_W'((t - STEP_R) / BATCHES);
        lane_batch_next = BATCH_W'((t - STEP_R) % BATCHES);
        lane_claims     = lane_claims + 1'b1;
      end
      if (tok[t-1] && (t >= STEP_U) && (t < STEP_U + REMAIN * BATCHES)) begin
        lane_op_next    = LANE_UPROD;
        lane_col_next   = COL_W'((t - STEP_U) / BATCHES);
        lane_batch_next = BATCH_W'((t - STEP_U) % BATCHES);
        lane_claims     = lane_claims + 1'b1;
      end
      if (tok[t-1] && (t == STEP_Q)) begin
        misc_op_next = MISC_SQRT;
        misc_claims  = misc_claims + 1'b1;
      end
      if (tok[t-1] && (t == STEP_RKK)) begin
        misc_op_next = MISC_RKK;
        misc_claims  = misc_claims + 1'b1;
      end
      for (int c = 0; c < int'(REMAIN); c++) begin
        if (tok[t-1] && (t == step_scale(K, c))) begin
          misc_op_next  = MISC_SCALE;
          misc_col_next = COL_W'(c);
          misc_claims   = misc_claims + 1'b1;
        end
      end
    end
    lane_slot_next = 2'(source(int'(lane_col_next), work_pick_q));
  end

  // Operations in the multiply cycle and the one after
  lsd_qr_lane_op_e               lane_op;
  logic            [  COL_W-1:0] lane_col;
  logic            [BATCH_W-1:0] lane_batch;
  lsd_qr_misc_op_e               misc_op;
  logic            [  COL_W-1:0] misc_col;
  lsd_qr_lane_op_e               lane_op_q;
  logic            [  COL_W-1:0] lane_col_q;
  logic            [BATCH_W-1:0] lane_batch_q;
  lsd_qr_misc_op_e               misc_op_q;
  // The last step has no remaining columns, so it leaves the column of its misc operations unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [  COL_W-1:0] misc_col_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_op      <= LANE_IDLE;
      lane_col     <= '0;
      lane_batch   <= '0;
      misc_op      <= MISC_IDLE;
      misc_col     <= '0;
      lane_op_q    <= LANE_IDLE;
      lane_col_q   <= '0;
      lane_batch_q <= '0;
      misc_op_q    <= MISC_IDLE;
      misc_col_q   <= '0;
    end else begin
      lane_op      <= lane_op_next;
      lane_col     <= lane_col_next;
      lane_batch   <= lane_batch_next;
      misc_op      <= misc_op_next;
      misc_col     <= misc_col_next;
      lane_op_q    <= lane_op;
      lane_col_q   <= lane_col;
      lane_batch_q <= lane_batch;
      misc_op_q    <= misc_op;
      misc_col_q   <= misc_col;
    end
  end

  // Lane operands
  lsd_qr_q_t    [QR_ROWS-1:0] q_q;
  lsd_qr_cplx_t [R_SLOTS-1:0] rval_q;
  logic signed  [    A_W-1:0] lane_x [LANES][4];
  logic signed  [    Q_W-1:0] lane_y [LANES][4];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned row;
      lsd_qr_cplx_t a0;
      lsd_qr_cplx_t a1;
      lsd_qr_q_t q;
      lsd_qr_cplx_t r;
      lane_x[lane] = '{default: '0};
      lane_y[lane] = '{default: '0};
      row = 0;
      a0 = '0;
      a1 = '0;
      q = '0;
      r = '0;
      case (lane_op_next)
        LANE_QPROD: begin
          row = 2 * (int'(lane_batch_next) * LANES + lane);
          if (row < Q_ROWS) begin
            a0 = picked_col.a[ROW_W'(row)];
            a1 = picked_col.a[ROW_W'(row+1)];
            lane_x[lane] = '{a0.re, a0.im, a1.re, a1.im};
            lane_y[lane] = '{default: $signed({1'b0, w_now})};
          end
        end
        LANE_RPROD: begin
          row = int'(lane_batch_next) * LANES + lane;
          if (row < QR_ROWS) begin
            a0 = work_cols_q[slot_index(lane_slot_next)].a[ROW_W'(row)];
            q = q_q[ROW_W'(row)];
            lane_x[lane] = '{a0.re, a0.im, a0.im, a0.re};
            lane_y[lane] = '{q.re, q.im, q.re, q.im};
          end
        end
        LANE_UPROD: begin
          row = int'(lane_batch_next) * LANES + lane;
          if (row < QR_ROWS) begin
            r = rval_q[rval_index(lane_col_next)];
            q = q_q[ROW_W'(row)];
            lane_x[lane] = '{r.re, r.im, r.re, r.im};
            lane_y[lane] = '{q.re, q.im, q.im, q.re};
          end
        end
        default: ;
      endcase
    end
  end

  // Lane multipliers. Products 0 to 3 are, per operation,
  //   q:      a0.re w, a0.im w, a1.re w, a1.im w
  //   r:      a.re q.re, a.im q.im, a.im q.re, a.re q.im
  //   update: R.re q.re, R.im q.im, R.re q.im, R.im q.re
  // The partial products are formed from lane_x and lane_y and registered in the operand stage.
  logic signed [PROD_W-1:0] prod_q[LANES][4];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar m = 0; m < 4; m++) begin : g_mul
      lsd_qr_mul #(
          .X_W(A_W),
          .Y_W(Q_W)
      ) u_mul (
          .clk       (clk),
          .operand_en(lane_op_next != LANE_IDLE),
          .x         (lane_x[lane][m]),
          .y         (lane_y[lane][m]),
          .product_en(lane_op != LANE_IDLE),
          .product_q (prod_q[lane][m])
      );
    end
  end

  // q = sat(scale16(a, w, s), 18)
  always_ff @(posedge clk) begin
    if (lane_op_q == LANE_QPROD) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned row;
        int unsigned shift;
        row   = 2 * (int'(lane_batch_q) * LANES + lane);
        shift = Q_SHIFT + int'(shift_q);
        if (row < Q_ROWS) begin
          for (int unsigned m = 0; m < 4; m++) begin
            logic signed [WIDE_W-1:0] rounded;
            rounded = (WIDE_W'(prod_q[lane][m]) + round_bit(shift)) >>> shift;
            if (m == 0) q_q[ROW_W'(row)].re <= sat_q(rounded);
            if (m == 1) q_q[ROW_W'(row)].im <= sat_q(rounded);
            if (m == 2) q_q[ROW_W'(row+1)].re <= sat_q(rounded);
            if (m == 3) q_q[ROW_W'(row+1)].im <= sat_q(rounded);
          end
        end
      end
    end
  end

  // Projections, summed over the lanes and then over the batches of a column
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;

  always_comb begin
    acc_re = (lane_batch_q == '0) ? ACC_W'(round_bit(R_SHIFT)) : acc_re_q;
    acc_im = (lane_batch_q == '0) ? ACC_W'(round_bit(R_SHIFT)) : acc_im_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      acc_re = acc_re + ACC_W'(prod_q[lane][0]) + ACC_W'(prod_q[lane][1]);
      acc_im = acc_im + ACC_W'(prod_q[lane][2]) - ACC_W'(prod_q[lane][3]);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_op_q == LANE_RPROD) begin
      acc_re_q <= acc_re;
      acc_im_q <= acc_im;
      if (lane_batch_q == BATCH_W'(BATCHES - 1)) begin
        rval_q[rval_index(lane_col_q)].re <= sat_a(WIDE_W'(acc_re >>> R_SHIFT));
        rval_q[rval_index(lane_col_q)].im <= sat_a(WIDE_W'(acc_im >>> R_SHIFT));
      end
    end
  end

  // Misc multipliers
  logic signed [        A_W-1:0] rkk_q;
  logic signed [        R_W-1:0] rkk_scaled_q;
  logic signed [        R_W-1:0] rkk_scaled;
  logic signed [   MISC_X_W-1:0] misc_x;
  logic signed [   MISC_Y_W-1:0] misc_y;
  logic signed [        A_W-1:0] misc_u;
  logic signed [    SCALE_W-1:0] misc_v;
  logic signed [MISC_PROD_W-1:0] misc_xy_q;
  // The last step has no scaled entries of remaining columns for this product
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [     PROD_W-1:0] misc_uv_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    SCALE_W-1:0] step_a;

  assign step_a = SCALE_W'(step_q16(work_bundle_q.modulation));

  always_comb begin
    misc_x = '0;
    misc_y = '0;
    misc_u = '0;
    misc_v = '0;
    unique case (misc_op_next)
      MISC_SQRT: begin
        misc_x = MISC_X_W'(work_norm_q);
        misc_y = MISC_Y_W'(w_now);
      end
      MISC_RKK: begin
        misc_x = MISC_X_W'(rkk_q);
        misc_y = MISC_Y_W'(step_a);
      end
      MISC_SCALE: begin
        misc_x = MISC_X_W'(rval_q[rval_index(misc_col_next)].re);
        misc_y = MISC_Y_W'(step_a);
        misc_u = rval_q[rval_index(misc_col_next)].im;
        misc_v = step_a;
      end
      default: ;
    endcase
  end

  // Split like the lane multipliers. The product of the norm is 52 bits wide, so the operand
  // stage also takes two carry-save levels off its adder tree.
  lsd_qr_mul #(
      .X_W        (MISC_X_W),
      .Y_W        (MISC_Y_W),
      .PROD_W     (MISC_PROD_W),
      .SAVE_LEVELS(2)
  ) u_misc_xy (
      .clk       (clk),
      .operand_en(misc_op_next != MISC_IDLE),
      .x         (misc_x),
      .y         (misc_y),
      .product_en(misc_op != MISC_IDLE),
      .product_q (misc_xy_q)
  );

  lsd_qr_mul #(
      .X_W   (A_W),
      .Y_W   (SCALE_W),
      .PROD_W(PROD_W)
  ) u_misc_uv (
      .clk       (clk),
      .operand_en(misc_op_next != MISC_IDLE),
      .x         (misc_u),
      .y         (misc_v),
      .product_en(misc_op != MISC_IDLE),
      .product_q (misc_uv_q)
  );

  // R_kk = sat(sqrt14(n, w, s), 20) and its scaled value
  always_ff @(posedge clk) begin
    if (misc_op_q == MISC_SQRT) begin
      int unsigned shift;
      shift = RKK_SHIFT + int'(shift_q);
      rkk_q <= sat_a((WIDE_W'(misc_xy_q) + round_bit(shift)) >>> shift);
    end
    if (misc_op_q == MISC_RKK) begin
      rkk_scaled_q <= scale_r(PROD_W'(misc_xy_q));
    end
  end

  // The last step writes its bundle in the cycle the scaled R_kk leaves the multiplier
  assign rkk_scaled = (misc_op_q == MISC_RKK) ? scale_r(PROD_W'(misc_xy_q)) : rkk_scaled_q;

  // Outputs to the next step
  if (REMAIN > 0) begin : g_next
    lsd_qr_cplx_t [     LANES-1:0] col_a_next;
    lsd_qr_cplx_t [     LANES-1:0] col_a;
    lsd_qr_cplx_t [     LANES-1:0] col_a_q;
    logic                          upd_en_q;
    logic         [     COL_W-1:0] upd_col_q;
    logic         [   BATCH_W-1:0] upd_batch_q;
    lsd_qr_cplx_t [     LANES-1:0] upd_q;
    logic                          square_en_q;
    logic         [     COL_W-1:0] square_col_q;
    logic         [   BATCH_W-1:0] square_batch_q;
    logic         [  SQUARE_W-1:0] square_q       [LANES][2];
    logic         [NORM_ACC_W-1:0] norm_acc_q;
    logic         [NORM_ACC_W-1:0] norm_acc;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upd_en_q       <= 1'b0;
        upd_col_q      <= '0;
        upd_batch_q    <= '0;
        square_en_q    <= 1'b0;
        square_col_q   <= '0;
        square_batch_q <= '0;
      end else begin
        upd_en_q       <= lane_op_q == LANE_UPROD;
        upd_col_q      <= lane_col_q;
        upd_batch_q    <= lane_batch_q;
        square_en_q    <= upd_en_q;
        square_col_q   <= upd_col_q;
        square_batch_q <= upd_batch_q;
      end
    end

    // Entries to update, read with the operands and carried to the sum. Reading them here keeps
    // the last read of the working set ahead of the copy of the next matrix.
    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned row;
        row = int'(lane_batch_next) * LANES + lane;
        col_a_next[lane] = '0;
        if (row < QR_ROWS) begin
          col_a_next[lane] = work_cols_q[slot_index(lane_slot_next)].a[ROW_W'(row)];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lane_op_next == LANE_UPROD) begin
        col_a <= col_a_next;
      end
      if (lane_op == LANE_UPROD) begin
        col_a_q <= col_a;
      end
    end

    // Updated column entries, a - rnd(R q, 16) folded into one sum per part
    lsd_qr_cplx_t [LANES-1:0] updated;

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic signed [WIDE_W-1:0] sum_re;
        logic signed [WIDE_W-1:0] sum_im;
        sum_re = (WIDE_W'(col_a_q[lane].re) <<< R_SHIFT) + ROUND_DOWN -
            WIDE_W'(prod_q[lane][0]) + WIDE_W'(prod_q[lane][1]);
        sum_im = (WIDE_W'(col_a_q[lane].im) <<< R_SHIFT) + ROUND_DOWN -
            WIDE_W'(prod_q[lane][2]) - WIDE_W'(prod_q[lane][3]);
        updated[lane].re = sat_a(sum_re >>> R_SHIFT);
        updated[lane].im = sat_a(sum_im >>> R_SHIFT);
      end
    end

    always_ff @(posedge clk) begin
      if (lane_op_q == LANE_UPROD) begin
        upd_q <= updated;
      end
    end

    // Squares of the updated entries, straight from their register
    always_ff @(posedge clk) begin
      if (upd_en_q) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          square_q[lane][0] <= SQUARE_W'(upd_q[lane].re) * SQUARE_W'(upd_q[lane].re);
          square_q[lane][1] <= SQUARE_W'(upd_q[lane].im) * SQUARE_W'(upd_q[lane].im);
        end
      end
    end

    // n = floor(sum / 2^12), summed over the lanes and then over the batches of a column
    always_comb begin
      norm_acc = (square_batch_q == '0) ? '0 : norm_acc_q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        norm_acc = norm_acc + NORM_ACC_W'(square_q[lane][0]) + NORM_ACC_W'(square_q[lane][1]);
      end
    end

    always_ff @(posedge clk) begin
      if (square_en_q) begin
        norm_acc_q <= norm_acc;
      end
    end

    // Column entries, norms and scaled R as they become ready, the rest of each column at once
    always_ff @(posedge clk) begin
      if (lane_op_q == LANE_UPROD) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          int unsigned row;
          row = int'(lane_batch_q) * LANES + lane;
          if ((row < QR_ROWS) && (int'(lane_col_q) < OUT_SLOTS)) begin
            out_cols[lane_col_q].a[row] <= updated[lane];
          end
        end
      end

      if (square_en_q && (square_batch_q == BATCH_W'(BATCHES - 1)) &&
          (int'(square_col_q) < OUT_SLOTS)) begin
        out_cols[square_col_q].norm <= NORM_W'(norm_acc >> NORM_SHIFT);
      end

      if ((misc_op_q == MISC_SCALE) && (int'(misc_col_q) < OUT_SLOTS)) begin
        out_cols[misc_col_q].rcol[K].re <= scale_r(PROD_W'(misc_xy_q));
        out_cols[misc_col_q].rcol[K].im <= scale_r(misc_uv_q);
      end

      if (tok[T_BUNDLE]) begin
        for (int unsigned c = 0; c < OUT_SLOTS; c++) begin
          out_cols[c].active <= work_cols_q[source(c, work_pick_q)].active;
          out_cols[c].index  <= work_cols_q[source(c, work_pick_q)].index;
          for (int i = 0; i < int'(K); i++) begin
            out_cols[c].rcol[i] <= work_cols_q[source(c, work_pick_q)].rcol[i];
          end
          for (int i = int'(K) + 1; i < int'(QR_STEPS) - 1; i++) begin
            out_cols[c].rcol[i] <= '0;
          end
        end
      end
    end
  end else begin : g_last
    // The last step has no remaining column
    assign out_cols = '0;
  end

  // Finished row of Q^H, column of R' and permutation entry
  always_ff @(posedge clk) begin
    if (tok[T_BUNDLE]) begin
      out_bundle <= work_bundle_q;
      if (K < int'(work_bundle_q.nt)) begin
        out_bundle.entry.perm[K] <= picked_col.index;
        out_bundle.entry.r[K] <= rkk_scaled;
        for (int i = 0; i < int'(K); i++) begin
          out_bundle.entry.r[4+2*off_index(i, K)] <= picked_col.rcol[i].re;
          out_bundle.entry.r[5+2*off_index(i, K)] <= picked_col.rcol[i].im;
        end
        for (int unsigned i = 0; i < MAX_NR; i++) begin
          if (i < int'(work_bundle_q.nr)) begin
            out_bundle.entry.qh[K*MAX_NR+i] <= {
              round_qh(q_q[i].im, 1'b1), round_qh(q_q[i].re, 1'b0)
            };
          end
        end
      end
    end
  end

endmodule

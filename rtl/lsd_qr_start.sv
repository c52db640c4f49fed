// Start stage of the QR unit. It takes the matrix in the acceptance cycle, sends 4 nv to the
// rsqrt in the same cycle, and meanwhile sums the squared channel entries of each column, one
// row per cycle. When the rsqrt answers we form sigma, inv_nv and sigma^2 on one multiplier whose
// partial products are registered a cycle ahead, and in the last cycle write the extended
// columns, their norms and the matrix header for step 0.
module lsd_qr_start
  import lsd_pkg::*;
  import lsd_qr_pkg::*;
(
    input  logic                               clk,
    input  logic           [   START_SPAN-1:0] tok,
    input  lsd_qr_in_t                         qr_in,
    output logic           [       NORM_W-1:0] rsqrt_norm,
    input  logic           [      RSQRT_W-1:0] rsqrt_w,
    input  logic           [RSQRT_SHIFT_W-1:0] rsqrt_shift,
    output lsd_qr_col_t    [       MAX_NT-1:0] start_cols,
    output lsd_qr_bundle_t                     start_bundle
);

  localparam int unsigned T_BETA = 2;
  localparam int unsigned T_SQUARE = 1;
  localparam int unsigned T_SIGMA = RSQRT_LATENCY + 1;
  localparam int unsigned T_SIGMA2 = T_SIGMA + OPERAND_REUSE;
  localparam int unsigned T_WRITE = START_SPAN - 1;
  localparam int unsigned MUL_U_W = A_W;
  localparam int unsigned SIGMA_SHIFT = NORM_FRAC + RSQRT_FRAC - A_FRAC - RSQRT_EXP;
  localparam int unsigned START_SHIFT = A_FRAC - IQ_FRAC;
  localparam int unsigned INV_PROD_W = 2 * RSQRT_W;

  // Only matrices load this register, so its marker bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  lsd_qr_in_t in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (tok[0]) begin
      in_q <= qr_in;
    end
  end

  assign rsqrt_norm = NORM_W'({qr_in.nv, 2'b00});

  // Channel entry with rows from Nr and columns from Nt forced to zero
  typedef logic [MAX_NR-1:0][MAX_NT-1:0][$bits(lsd_iq_t)-1:0] channel_t;

  function automatic lsd_iq_t entry_of(input channel_t h, input logic [2:0] nr,
                                       input logic [2:0] nt, input int unsigned row,
                                       input int unsigned column);
    if ((row < int'(nr)) && (column < int'(nt))) return lsd_iq_t'(h[row][column]);
    return '0;
  endfunction

  // Squares, one channel row per cycle
  logic [       1:0]             square_row;
  logic                          square_en;
  logic [       1:0]             sum_row;
  logic                          sum_en;
  logic [MAX_NT-1:0][  SQ_W-1:0] square_re_q;
  logic [MAX_NT-1:0][  SQ_W-1:0] square_im_q;
  logic [MAX_NT-1:0][HSUM_W-1:0] hsum_q;

  always_comb begin
    square_en  = 1'b0;
    square_row = '0;
    sum_en     = 1'b0;
    sum_row    = '0;
    for (int unsigned row = 0; row < MAX_NR; row++) begin
      if (tok[T_SQUARE+row]) begin
        square_en  = 1'b1;
        square_row = 2'(row);
      end
      if (tok[T_SQUARE+1+row]) begin
        sum_en  = 1'b1;
        sum_row = 2'(row);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (square_en) begin
      for (int unsigned column = 0; column < MAX_NT; column++) begin
        lsd_iq_t value;
        logic signed [SQ_W-1:0] re;
        logic signed [SQ_W-1:0] im;
        value = entry_of(in_q.h, in_q.nr, in_q.nt, int'(square_row), column);
        re = SQ_W'(value.re);
        im = SQ_W'(value.im);
        square_re_q[column] <= re * re;
        square_im_q[column] <= im * im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_en) begin
      for (int unsigned column = 0; column < MAX_NT; column++) begin
        hsum_q[column] <= ((sum_row == '0) ? '0 : hsum_q[column]) +
            HSUM_W'(square_re_q[column]) + HSUM_W'(square_im_q[column]);
      end
    end
  end

  // Shared multiplier for beta, sigma and sigma^2
  logic [      MUL_U_W-1:0] mul_a;
  logic [      MUL_U_W-1:0] mul_b;
  logic                     mul_load;
  logic [      RSQRT_W-1:0] mul_b_q;
  logic [    2*MUL_U_W-1:0] mul_q;
  logic [   INV_PROD_W-1:0] inv_prod_q;
  logic [RSQRT_SHIFT_W-1:0] shift_q;
  logic [          A_W-1:0] sigma_q;
  logic [     INV_NV_W-1:0] inv_nv_q;
  logic [       BETA_W-1:0] beta_q;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (tok[T_BETA-1]) begin
      mul_a = MUL_U_W'(in_q.nv);
      mul_b = MUL_U_W'(step_sq_q16(in_q.modulation));
    end
    if (tok[T_SIGMA-1]) begin
      mul_a = MUL_U_W'({in_q.nv, 2'b00});
      mul_b = MUL_U_W'(rsqrt_w);
    end
    if (tok[T_SIGMA2-1]) begin
      mul_a = sigma_q;
      mul_b = sigma_q;
    end
  end

  assign mul_load = tok[T_BETA-1] || tok[T_SIGMA-1] || tok[T_SIGMA2-1];

  always_ff @(posedge clk) begin
    if (mul_load) begin
      mul_b_q <= RSQRT_W'(mul_b);
    end
  end

  // The operands are unsigned, so each gets a zero sign bit
  lsd_qr_mul #(
      .X_W   (MUL_U_W + 1),
      .Y_W   (MUL_U_W + 1),
      .PROD_W(2 * MUL_U_W)
  ) u_mul (
      .clk       (clk),
      .operand_en(mul_load),
      .x         ({1'b0, mul_a}),
      .y         ({1'b0, mul_b}),
      .product_en(tok[T_BETA] || tok[T_SIGMA] || tok[T_SIGMA2]),
      .product_q (mul_q)
  );

  // The rsqrt answer sits in mul_b_q during the sigma product, so w w is formed from it too
  always_ff @(posedge clk) begin
    if (tok[T_SIGMA-1]) begin
      shift_q <= rsqrt_shift;
    end
    if (tok[T_SIGMA]) begin
      inv_prod_q <= RSQRT_W'(mul_b_q) * RSQRT_W'(mul_b_q);
    end
  end

  // beta = usat(rnd(nv * A2_q, 8), 24)
  always_ff @(posedge clk) begin
    if (tok[T_BETA+1]) begin
      logic [WIDE_W-1:0] rounded;
      rounded = (WIDE_W'(mul_q) + WIDE_W'(1 << 7)) >> 8;
      beta_q <= (rounded > WIDE_W'((1 << BETA_W) - 1)) ? BETA_W'((1 << BETA_W) - 1) :
          rounded[BETA_W-1:0];
    end
  end

  // sigma = sat(sqrt14(4 nv, w, s), 20) and inv_nv = usat(rnd(w w, 10 + 2 s), 16)
  always_ff @(posedge clk) begin
    if (tok[T_SIGMA+1]) begin
      logic [WIDE_W-1:0] sigma_wide;
      logic [WIDE_W-1:0] inv_wide;
      int unsigned sigma_shift;
      int unsigned inv_shift;
      sigma_shift = SIGMA_SHIFT + int'(shift_q);
      inv_shift = 10 + 2 * int'(shift_q);
      sigma_wide = (WIDE_W'(mul_q) + round_bit(sigma_shift)) >> sigma_shift;
      inv_wide = (WIDE_W'(inv_prod_q) + round_bit(inv_shift)) >> inv_shift;
      sigma_q <= (sigma_wide > WIDE_W'((1 << (A_W - 1)) - 1)) ? A_W'((1 << (A_W - 1)) - 1) :
          sigma_wide[A_W-1:0];
      inv_nv_q <= (inv_wide > WIDE_W'((1 << INV_NV_W) - 1)) ? INV_NV_W'((1 << INV_NV_W) - 1) :
          inv_wide[INV_NV_W-1:0];
    end
  end

  // Extended columns, norms and header for step 0
  always_ff @(posedge clk) begin
    if (tok[T_WRITE]) begin
      for (int unsigned column = 0; column < MAX_NT; column++) begin
        start_cols[column].active <= column < int'(in_q.nt);
        start_cols[column].index  <= 2'(column);
        start_cols[column].norm   <= NORM_W'(hsum_q[column]) + NORM_W'(mul_q >> NORM_SHIFT);
        start_cols[column].rcol   <= '0;
        for (int unsigned row = 0; row < MAX_NR; row++) begin
          lsd_iq_t value;
          value = entry_of(in_q.h, in_q.nr, in_q.nt, row, column);
          start_cols[column].a[row].re <= A_W'(value.re) <<< START_SHIFT;
          start_cols[column].a[row].im <= A_W'(value.im) <<< START_SHIFT;
          start_cols[column].a[MAX_NR+row].re <=
              ((row == column) && (column < int'(in_q.nt))) ? sigma_q : '0;
          start_cols[column].a[MAX_NR+row].im <= '0;
        end
      end
      start_bundle.bank <= in_q.bank;
      start_bundle.subcarrier <= in_q.subcarrier;
      start_bundle.modulation <= in_q.modulation;
      start_bundle.nr <= in_q.nr;
      start_bundle.nt <= in_q.nt;
      start_bundle.entry <= '0;
      start_bundle.entry.inv_nv <= inv_nv_q;
      start_bundle.entry.beta <= beta_q;
    end
  end

endmodule

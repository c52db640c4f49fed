// Rotation of the received vector by Q^H and real-value decomposition
//
// One stream is rotated per advance cycle. Stream 0 multiplies straight from the input, and the
// other rows of Q^H wait in a shift register with the samples and R'. Every stream spends one
// cycle in the multipliers and one in the adder tree, so the context of an input in cycle x is in
// the output register in cycle x + 1 + Nt.
module lsd_rotate
  import lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [ROTATE_LEAVES-1:0] advance,
    input logic flush,

    // Q^H and R' of the store entry, samples and configuration
    input logic                                       rot_in_valid,
    input logic     [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh,
    input logic     [ NUM_R-1:0][            R_W-1:0] rot_in_r,
    input lsd_iq_t  [MAX_NR-1:0]                      rot_in_y,
    input logic     [       2:0]                      rot_in_nt,
    input logic     [       2:0]                      rot_in_nr,
    input lsd_mod_e                                   rot_in_modulation,
    input logic     [       3:0]                      rot_in_k,

    // Context
    output logic     rot_out_valid,
    output lsd_ctx_t rot_out_ctx
);

  localparam int unsigned PROD_W = QH_W + IQ_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned ROUND_SHIFT = 9;
  localparam int unsigned ROUND_W = SUM_W - ROUND_SHIFT;
  localparam int unsigned STREAM_W = 2;

  typedef lsd_qh_t [MAX_NR-1:0] qh_row_t;

  // Products of one complex multiply
  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
    logic signed [PROD_W-1:0] ir;
  } prod_t;

  // Held input
  qh_row_t [MAX_NT-2:0] hold_qh_q;
  lsd_iq_t [MAX_NR-1:0] hold_y_q;
  logic [NUM_R-1:0][R_W-1:0] hold_r_q;
  logic [2:0] hold_nt_q;
  lsd_mod_e hold_modulation_q;
  logic [3:0] hold_k_q;

  logic busy_q;
  logic [STREAM_W-1:0] stream_q;

  // Multiplier stage
  qh_row_t in_qh_row0;
  lsd_iq_t [MAX_NR-1:0] in_y_masked;
  qh_row_t mul_qh;
  lsd_iq_t [MAX_NR-1:0] mul_y;
  logic [MAX_NR-1:0] mul_lane_on;
  logic mul_valid;
  logic [STREAM_W-1:0] mul_stream;
  logic mul_last;

  logic prod_valid_q;
  logic [STREAM_W-1:0] prod_stream_q;
  logic prod_last_q;
  prod_t [MAX_NR-1:0] prod_q;

  // Sum stage
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [Z_W-1:0] z_re;
  logic signed [Z_W-1:0] z_im;
  logic [MAX_LEVELS-1:0][Z_W-1:0] z_next;
  logic [MAX_LEVELS-1:0][Z_W-1:0] z_work_q;

  logic out_valid_q;
  lsd_ctx_t out_ctx_q;

  // Saturating round of a sum with 20 fraction bits to z with 11
  function automatic logic signed [Z_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [  SUM_W-1:0] biased;
    logic signed [ROUND_W-1:0] rounded;
    biased  = value + SUM_W'(1 << (ROUND_SHIFT - 1));
    rounded = ROUND_W'(biased >>> ROUND_SHIFT);
    if (rounded > ROUND_W'((1 << (Z_W - 1)) - 1)) begin
      return Z_W'((1 << (Z_W - 1)) - 1);
    end else if (rounded < -ROUND_W'(1 << (Z_W - 1))) begin
      return Z_W'(1 << (Z_W - 1));
    end
    return Z_W'(rounded);
  endfunction

  // Input row 0 and samples, zero from Nr up
  always_comb begin
    for (int i = 0; i < MAX_NR; i++) begin
      in_qh_row0[i]  = lsd_qh_t'(rot_in_qh[i]);
      in_y_masked[i] = (3'(i) < rot_in_nr) ? rot_in_y[i] : '0;
    end
  end

  // Hold registers
  always_ff @(posedge clk) begin
    if (advance && rot_in_valid) begin
      for (int k = 1; k < MAX_NT; k++) begin
        for (int i = 0; i < MAX_NR; i++) begin
          hold_qh_q[k-1][i] <= lsd_qh_t'(rot_in_qh[MAX_NR*k+i]);
        end
      end
      hold_y_q <= in_y_masked;
      hold_r_q <= rot_in_r;
      hold_nt_q <= rot_in_nt;
      hold_modulation_q <= rot_in_modulation;
      hold_k_q <= rot_in_k;
    end else if (advance && busy_q) begin
      hold_qh_q <= {qh_row_t'('0), hold_qh_q[MAX_NT-2:1]};
    end
  end

  // Stream counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      stream_q <= '0;
    end else if (flush) begin
      busy_q   <= 1'b0;
      stream_q <= '0;
    end else if (advance) begin
      if (mul_valid) begin
        busy_q   <= !mul_last;
        stream_q <= mul_stream + 1'b1;
      end
    end
  end

  // Multiplier operands
  // Stream 0 multiplies the samples unmasked and zeroes the products from Nr up at the product
  // register, which keeps the Nr compare off the multiplier inputs. The held samples are masked
  // when they load.
  always_comb begin
    if (rot_in_valid) begin
      mul_valid  = 1'b1;
      mul_stream = '0;
      mul_last   = (rot_in_nt == 3'd1);
      mul_qh     = in_qh_row0;
      mul_y      = rot_in_y;
      for (int i = 0; i < MAX_NR; i++) begin
        mul_lane_on[i] = 3'(i) < rot_in_nr;
      end
    end else begin
      mul_valid   = busy_q;
      mul_stream  = stream_q;
      mul_last    = ({1'b0, stream_q} == hold_nt_q - 3'd1);
      mul_qh      = hold_qh_q[0];
      mul_y       = hold_y_q;
      mul_lane_on = '1;
    end
  end

  // Products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else if (flush) begin
      prod_valid_q <= 1'b0;
    end else if (advance) begin
      prod_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && mul_valid) begin
      prod_stream_q <= mul_stream;
      prod_last_q   <= mul_last;
      for (int i = 0; i < MAX_NR; i++) begin
        if (mul_lane_on[i]) begin
          prod_q[i].rr <= mul_qh[i].re * mul_y[i].re;
          prod_q[i].ii <= mul_qh[i].im * mul_y[i].im;
          prod_q[i].ri <= mul_qh[i].re * mul_y[i].im;
          prod_q[i].ir <= mul_qh[i].im * mul_y[i].re;
        end else begin
          prod_q[i] <= '0;
        end
      end
    end
  end

  // Sum and rounding
  always_comb begin
    sum_re = '0;
    sum_im = '0;
    for (int i = 0; i < MAX_NR; i++) begin
      sum_re = sum_re + SUM_W'(prod_q[i].rr) - SUM_W'(prod_q[i].ii);
      sum_im = sum_im + SUM_W'(prod_q[i].ri) + SUM_W'(prod_q[i].ir);
    end
    z_re = round_sat(sum_re);
    z_im = round_sat(sum_im);
  end

  // Real layout, zero from 2 Nt up
  always_comb begin
    z_next = (prod_stream_q == '0) ? '0 : z_work_q;
    z_next[2*prod_stream_q] = z_re;
    z_next[2*prod_stream_q+1] = z_im;
  end

  always_ff @(posedge clk) begin
    if (advance && prod_valid_q) begin
      z_work_q <= z_next;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= prod_valid_q && prod_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && prod_valid_q && prod_last_q) begin
      out_ctx_q.k          <= hold_k_q;
      out_ctx_q.modulation <= hold_modulation_q;
      out_ctx_q.nt         <= hold_nt_q;
      out_ctx_q.r          <= hold_r_q;
      out_ctx_q.z          <= z_next;
    end
  end

  assign rot_out_valid = out_valid_q;
  assign rot_out_ctx   = out_ctx_q;

endmodule

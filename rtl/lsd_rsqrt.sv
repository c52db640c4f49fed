// Reciprocal square root shared by the QR stages. One request per cycle, results come back
// RSQRT_LATENCY cycles later with the request's tag. We normalise n to u in [2^14, 2^16),
// look up the seed and run two Newton steps, each as a square, a product with u, a product
// with the error term and a subtraction, one multiply per cycle. The first step's subtraction
// shares a cycle with the second step's square.
module lsd_rsqrt
  import lsd_pkg::*;
#(
    parameter int unsigned TAG_W = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     req_valid,
    input  logic [        TAG_W-1:0] req_tag,
    input  logic [       NORM_W-1:0] req_norm,
    output logic                     rsp_valid,
    output logic [        TAG_W-1:0] rsp_tag,
    output logic [      RSQRT_W-1:0] rsp_w,
    output logic [RSQRT_SHIFT_W-1:0] rsp_shift
);

  localparam int unsigned NEWTON_STEPS = 2;
  localparam int unsigned U_W = 16;
  localparam int unsigned SQUARE_W = 2 * RSQRT_W;
  localparam int unsigned V_W = SQUARE_W - RSQRT_FRAC;
  localparam int unsigned ERR_W = 26;
  localparam int unsigned ERR_SHIFT = 31;
  localparam int unsigned ERR_LO_W = 13;
  localparam int unsigned ERR_HI_W = ERR_W - ERR_LO_W;
  localparam int unsigned PART_W = RSQRT_W + ERR_LO_W + 1;
  localparam int unsigned NEXT_W = RSQRT_W + 34;

  // Request register
  logic              in_valid_q;
  logic [ TAG_W-1:0] in_tag_q;
  logic [NORM_W-1:0] in_norm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= req_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      in_tag_q  <= req_tag;
      in_norm_q <= req_norm;
    end
  end

  // Normalise and seed
  logic [       NORM_W-1:0] norm_nonzero;
  logic [              5:0] norm_bits;
  logic [RSQRT_SHIFT_W-1:0] norm_shift;
  logic [          U_W-1:0] norm_u;
  logic [      RSQRT_W-1:0] seed;

  assign norm_nonzero = (in_norm_q == '0) ? NORM_W'(1) : in_norm_q;

  always_comb begin
    norm_bits = '0;
    for (int unsigned bit_index = 0; bit_index < NORM_W; bit_index++) begin
      if (norm_nonzero[bit_index]) norm_bits = 6'(bit_index + 1);
    end
  end

  // u = n * 2^(16 - 2s), taken from n placed above 16 zero bits and shifted right by 2s
  assign norm_shift = RSQRT_SHIFT_W'((norm_bits + 6'd1) >> 1);
  assign norm_u     = U_W'({norm_nonzero, {U_W{1'b0}}} >> {norm_shift, 1'b0});

  lsd_rsqrt_table u_table (
      .index(norm_u[U_W-1:U_W-7]),
      .value(seed)
  );

  logic                     seed_valid_q;
  logic [        TAG_W-1:0] seed_tag_q;
  logic [          U_W-1:0] seed_u_q;
  logic [RSQRT_SHIFT_W-1:0] seed_shift_q;
  logic [      RSQRT_W-1:0] seed_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q <= 1'b0;
    end else begin
      seed_valid_q <= in_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      seed_tag_q   <= in_tag_q;
      seed_u_q     <= norm_u;
      seed_shift_q <= norm_shift;
      seed_y_q     <= seed;
    end
  end

  // Newton steps
  logic [NEWTON_STEPS:0]                    step_valid;
  logic [NEWTON_STEPS:0][        TAG_W-1:0] step_tag;
  // The last Newton step hands u on although nothing after it needs it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NEWTON_STEPS:0][          U_W-1:0] step_u;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NEWTON_STEPS:0][RSQRT_SHIFT_W-1:0] step_shift;
  logic [NEWTON_STEPS:0][      RSQRT_W-1:0] step_y;

  assign step_valid[0] = seed_valid_q;
  assign step_tag[0]   = seed_tag_q;
  assign step_u[0]     = seed_u_q;
  assign step_shift[0] = seed_shift_q;
  assign step_y[0]     = seed_y_q;

  for (genvar step = 0; step < NEWTON_STEPS; step++) begin : g_newton
    logic                            square_valid_q;
    logic        [        TAG_W-1:0] square_tag_q;
    logic        [          U_W-1:0] square_u_q;
    logic        [RSQRT_SHIFT_W-1:0] square_shift_q;
    logic        [      RSQRT_W-1:0] square_y_q;
    logic        [          V_W-1:0] square_v_q;

    logic                            uv_valid_q;
    logic        [        TAG_W-1:0] uv_tag_q;
    logic        [          U_W-1:0] uv_u_q;
    logic        [RSQRT_SHIFT_W-1:0] uv_shift_q;
    logic        [      RSQRT_W-1:0] uv_y_q;
    logic        [        ERR_W-1:0] uv_q;

    logic                            err_valid_q;
    logic        [        TAG_W-1:0] err_tag_q;
    logic        [          U_W-1:0] err_u_q;
    logic        [RSQRT_SHIFT_W-1:0] err_shift_q;
    logic        [      RSQRT_W-1:0] err_y_q;
    logic signed [       PART_W-1:0] err_hi_q;
    logic signed [       PART_W-1:0] err_lo_q;

    logic                            result_valid;
    logic        [        TAG_W-1:0] result_tag;
    logic        [          U_W-1:0] result_u;
    logic        [RSQRT_SHIFT_W-1:0] result_shift;
    logic        [      RSQRT_W-1:0] result_y;

    logic signed [        ERR_W-1:0] err;
    logic signed [       ERR_HI_W:0] err_hi;
    logic signed [       ERR_LO_W:0] err_lo;
    logic signed [       NEXT_W-1:0] next_full;
    logic        [      RSQRT_W-1:0] next_y;

    // c = 3 * 2^31 - u * v is 2^32 - e with e = u * v - 2^31, so y * c / 2^32 = y - y * e / 2^32.
    // The seed table keeps |e| below 2^25 for every u, which the exhaustive rsqrt test confirms,
    // so we form only the low 26 bits of u * v, where 2^31 vanishes, and read them as e. We split
    // e to keep each multiplier near 17 x 14 bits.
    assign err = $signed(uv_q);
    assign err_hi = (ERR_HI_W + 1)'(err >>> ERR_LO_W);
    assign err_lo = {1'b0, err[ERR_LO_W-1:0]};
    assign next_full = (NEXT_W'($signed(
        {1'b0, err_y_q}
    )) <<< (ERR_SHIFT + 1)) - (NEXT_W'(err_hi_q) <<< ERR_LO_W) - NEXT_W'(err_lo_q);
    assign next_y = RSQRT_W'(next_full >>> (ERR_SHIFT + 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        square_valid_q <= 1'b0;
        uv_valid_q     <= 1'b0;
        err_valid_q    <= 1'b0;
      end else begin
        square_valid_q <= step_valid[step] && !flush;
        uv_valid_q     <= square_valid_q && !flush;
        err_valid_q    <= uv_valid_q && !flush;
      end
    end

    // Square of y
    always_ff @(posedge clk) begin
      if (step_valid[step]) begin
        square_tag_q   <= step_tag[step];
        square_u_q     <= step_u[step];
        square_shift_q <= step_shift[step];
        square_y_q     <= step_y[step];
        square_v_q     <= V_W'((SQUARE_W'(step_y[step]) * SQUARE_W'(step_y[step])) >> RSQRT_FRAC);
      end
    end

    // Product with u
    always_ff @(posedge clk) begin
      if (square_valid_q) begin
        uv_tag_q   <= square_tag_q;
        uv_u_q     <= square_u_q;
        uv_shift_q <= square_shift_q;
        uv_y_q     <= square_y_q;
        uv_q       <= ERR_W'(ERR_W'(square_u_q) * ERR_W'(square_v_q));
      end
    end

    // Product of y with both halves of e
    always_ff @(posedge clk) begin
      if (uv_valid_q) begin
        err_tag_q   <= uv_tag_q;
        err_u_q     <= uv_u_q;
        err_shift_q <= uv_shift_q;
        err_y_q     <= uv_y_q;
        err_hi_q    <= PART_W'($signed({1'b0, uv_y_q}) * err_hi);
        err_lo_q    <= PART_W'($signed({1'b0, uv_y_q}) * err_lo);
      end
    end

    // Subtraction. Every QR step waits for an rsqrt, so we save a cycle here and let the first
    // step's subtraction feed the next square directly. The last one is registered, because its
    // result drives the QR multipliers.
    if (step + 1 < NEWTON_STEPS) begin : g_direct
      assign result_valid = err_valid_q;
      assign result_tag   = err_tag_q;
      assign result_u     = err_u_q;
      assign result_shift = err_shift_q;
      assign result_y     = next_y;
    end else begin : g_registered
      logic                     next_valid_q;
      logic [        TAG_W-1:0] next_tag_q;
      logic [          U_W-1:0] next_u_q;
      logic [RSQRT_SHIFT_W-1:0] next_shift_q;
      logic [      RSQRT_W-1:0] next_y_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_valid_q <= 1'b0;
        end else begin
          next_valid_q <= err_valid_q && !flush;
        end
      end

      always_ff @(posedge clk) begin
        if (err_valid_q) begin
          next_tag_q   <= err_tag_q;
          next_u_q     <= err_u_q;
          next_shift_q <= err_shift_q;
          next_y_q     <= next_y;
        end
      end

      assign result_valid = next_valid_q;
      assign result_tag   = next_tag_q;
      assign result_u     = next_u_q;
      assign result_shift = next_shift_q;
      assign result_y     = next_y_q;
    end

    assign step_valid[step+1] = result_valid;
    assign step_tag[step+1]   = result_tag;
    assign step_u[step+1]     = result_u;
    assign step_shift[step+1] = result_shift;
    assign step_y[step+1]     = result_y;
  end

  // The last Newton result never exceeds 2^16 - 1 for u in range, but the clamp is part of the
  // definition and costs nothing
  assign rsp_valid = step_valid[NEWTON_STEPS];
  assign rsp_tag = step_tag[NEWTON_STEPS];
  assign rsp_shift = step_shift[NEWTON_STEPS];
  assign rsp_w     = (step_y[NEWTON_STEPS] > RSQRT_W'(1 << 16)) ? RSQRT_W'(1 << 16) :
      step_y[NEWTON_STEPS];

endmodule

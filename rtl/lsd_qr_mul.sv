// Signed multiplier of a QR lane, split over the operand and product stages. The operand stage
// recodes y into radix-4 Booth digits, selects the multiple of x for each digit and registers
// the partial products. The product stage only adds them up, written as one sum so that
// synthesis builds a single adder tree. The product is x * y in PROD_W bits.
module lsd_qr_mul #(
    parameter int unsigned X_W    = 20,
    parameter int unsigned Y_W    = 18,
    parameter int unsigned PROD_W = X_W + Y_W
) (
    input  logic                     clk,
    input  logic                     operand_en,
    input  logic signed [   X_W-1:0] x,
    input  logic signed [   Y_W-1:0] y,
    input  logic                     product_en,
    output logic signed [PROD_W-1:0] product_q
);

  localparam int unsigned DIGITS = (Y_W + 1) / 2;
  localparam int unsigned ROW_W = X_W + 1;

  // Each row is stored with its sign bit inverted, which equals the signed row plus 2^X_W. The
  // sum of these offsets is taken back out by a constant, so no row needs sign extension.
  function automatic logic [PROD_W-1:0] row_offsets();
    logic [PROD_W-1:0] offsets;
    offsets = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      offsets = offsets + (PROD_W'(1) << (X_W + 2 * digit));
    end
    return -offsets;
  endfunction

  localparam logic [PROD_W-1:0] ROW_OFFSETS = row_offsets();

  // Booth digits and partial products
  logic signed [2*DIGITS-1:0] y_ext;
  logic signed [   ROW_W-1:0] x_ext;
  logic        [   ROW_W-1:0] rows  [DIGITS];
  logic        [  DIGITS-1:0] negs;

  always_comb begin
    y_ext = (2 * DIGITS)'(y);
    x_ext = ROW_W'(x);
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      logic [2:0] bits;
      logic one;
      logic two;
      logic [ROW_W-1:0] multiple;
      bits = {y_ext[2*digit+1], y_ext[2*digit], (digit == 0) ? 1'b0 : y_ext[2*digit-1]};
      one = bits[1] ^ bits[0];
      two = (bits == 3'b011) || (bits == 3'b100);
      multiple = one ? x_ext : (two ? (x_ext << 1) : '0);
      rows[digit] = multiple ^ {ROW_W{bits[2]}};
      rows[digit][ROW_W-1] = ~rows[digit][ROW_W-1];
      negs[digit] = bits[2];
    end
  end

  logic [ ROW_W-1:0] rows_q [DIGITS];
  logic [DIGITS-1:0] negs_q;

  always_ff @(posedge clk) begin
    if (operand_en) begin
      rows_q <= rows;
      negs_q <= negs;
    end
  end

  // Sum of the partial products. The +1 of each negated row goes in below bit X_W, where the
  // offsets have no bits, so both share one word. This needs Y_W < X_W + 3.
  logic [PROD_W-1:0] corrections;
  logic [PROD_W-1:0] sum;

  always_comb begin
    corrections = ROW_OFFSETS;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      corrections[2*digit] = negs_q[digit];
    end
    sum = corrections;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      sum = sum + (PROD_W'(rows_q[digit]) << (2 * digit));
    end
  end

  always_ff @(posedge clk) begin
    if (product_en) begin
      product_q <= $signed(sum);
    end
  end

endmodule

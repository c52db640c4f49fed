// Signed multiplier of a QR lane, split over the operand and product stages. The operand stage
// recodes y into radix-4 Booth digits, selects the multiple of x for each digit and registers
// the partial products. The product stage only adds them up, written as one sum so that
// synthesis builds a single adder tree. With SAVE_LEVELS above zero the operand stage also
// reduces the partial products by that many carry-save levels, for products too wide for one
// stage. The product is x * y in PROD_W bits.
module lsd_qr_mul #(
    parameter int unsigned X_W         = 20,
    parameter int unsigned Y_W         = 18,
    parameter int unsigned PROD_W      = X_W + Y_W,
    parameter int unsigned SAVE_LEVELS = 0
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

  // Words left of n after the given number of carry-save levels
  function automatic int unsigned words_after(input int unsigned n, input int unsigned levels);
    int unsigned count;
    count = n;
    for (int unsigned step = 0; step < levels; step++) begin
      count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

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

  // The +1 of each negated row goes in below bit X_W, where the offsets have no bits, so both
  // share one word. The top digit's +1 sits at bit 2 * DIGITS - 2, which must stay below X_W.
  if (2 * DIGITS > X_W + 1) begin : g_width_check
    $error("lsd_qr_mul: Y_W rounded up to even must not exceed X_W + 1");
  end

  function automatic logic [PROD_W-1:0] correction_word(input logic [DIGITS-1:0] neg_bits);
    logic [PROD_W-1:0] word;
    word = ROW_OFFSETS;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      word[2*digit] = neg_bits[digit];
    end
    return word;
  endfunction

  logic [PROD_W-1:0] sum;

  if (SAVE_LEVELS == 0) begin : g_rows
    logic [ ROW_W-1:0] rows_q [DIGITS];
    logic [DIGITS-1:0] negs_q;

    always_ff @(posedge clk) begin
      if (operand_en) begin
        rows_q <= rows;
        negs_q <= negs;
      end
    end

    always_comb begin
      sum = correction_word(negs_q);
      for (int unsigned digit = 0; digit < DIGITS; digit++) begin
        sum = sum + (PROD_W'(rows_q[digit]) << (2 * digit));
      end
    end
  end else begin : g_save
    localparam int unsigned TERMS = DIGITS + 1;
    localparam int unsigned WORDS = words_after(TERMS, SAVE_LEVELS);

    // Each level adds groups of three words into a sum and a carry word
    logic [PROD_W-1:0] words  [WORDS];
    logic [PROD_W-1:0] words_q[WORDS];

    always_comb begin
      logic [PROD_W-1:0] level[TERMS];
      logic [PROD_W-1:0] next [TERMS];
      for (int unsigned digit = 0; digit < DIGITS; digit++) begin
        level[digit] = PROD_W'(rows[digit]) << (2 * digit);
      end
      level[DIGITS] = correction_word(negs);
      for (int unsigned step = 0; step < SAVE_LEVELS; step++) begin
        next = '{default: '0};
        for (int unsigned group = 0; group < words_after(TERMS, step) / 3; group++) begin
          next[2*group] = level[3*group] ^ level[3*group+1] ^ level[3*group+2];
          next[2*group+1] = ((level[3*group] & level[3*group+1]) |
                             (level[3*group] & level[3*group+2]) |
                             (level[3*group+1] & level[3*group+2])) << 1;
        end
        for (int unsigned rest = 0; rest < words_after(TERMS, step) % 3; rest++) begin
          next[2*(words_after(TERMS, step)/3)+rest] = level[3*(words_after(TERMS, step)/3)+rest];
        end
        level = next;
      end
      for (int unsigned word = 0; word < WORDS; word++) begin
        words[word] = level[word];
      end
    end

    always_ff @(posedge clk) begin
      if (operand_en) begin
        words_q <= words;
      end
    end

    always_comb begin
      sum = '0;
      for (int unsigned word = 0; word < WORDS; word++) begin
        sum = sum + words_q[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_en) begin
      product_q <= $signed(sum);
    end
  end

endmodule

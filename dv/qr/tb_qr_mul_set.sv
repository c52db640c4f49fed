// One QR multiplier under random stage enables, checked against a plain signed multiply. The
// pairs are every operand pair (EXHAUSTIVE) or the corner pairs followed by RANDOM_PAIRS random
// ones, and every pair must reach the product stage and be compared exactly once.
module tb_qr_mul_set #(
    parameter string           NAME         = "mul",
    parameter int unsigned     X_W          = 6,
    parameter int unsigned     Y_W          = 5,
    parameter int unsigned     PROD_W       = X_W + Y_W,
    parameter int unsigned     SAVE_LEVELS  = 0,
    parameter bit              EXHAUSTIVE   = 1'b0,
    parameter int unsigned     RANDOM_PAIRS = 0,
    parameter longint unsigned SEED         = 64'h1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned CORNERS = 9;
  localparam longint unsigned SEGMENT_CYCLES = 256;
  localparam longint unsigned MAX_RUN = 8;
  localparam int unsigned HELD_AGE = 3;
  localparam int unsigned LONG_HOLD = 4;
  localparam longint unsigned COVER_MIN = 50;
  localparam longint unsigned PAIRS = EXHAUSTIVE ? (64'd1 << (X_W + Y_W)) :
      longint'(CORNERS * CORNERS) + longint'(RANDOM_PAIRS);

  logic                     operand_en;
  logic signed [   X_W-1:0] x;
  logic signed [   Y_W-1:0] y;
  logic                     product_en;
  logic signed [PROD_W-1:0] product_q;

  lsd_qr_mul #(
      .X_W        (X_W),
      .Y_W        (Y_W),
      .PROD_W     (PROD_W),
      .SAVE_LEVELS(SAVE_LEVELS)
  ) dut (
      .clk       (clk),
      .operand_en(operand_en),
      .x         (x),
      .y         (y),
      .product_en(product_en),
      .product_q (product_q)
  );

  // Random source
  longint unsigned random_state;

  function automatic longint unsigned draw();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state;
  endfunction

  // Most negative and one above it, most positive, zero, minus one, one, both alternating
  // patterns and minus two
  function automatic longint unsigned corner(input int unsigned width, input int unsigned index);
    longint unsigned low;
    low = (64'd1 << (width - 1));
    case (index)
      0: return low;
      1: return low + 1;
      2: return low - 1;
      3: return 64'd0;
      4: return '1;
      5: return 64'd1;
      6: return 64'h5555_5555_5555_5555;
      7: return 64'haaaa_aaaa_aaaa_aaaa;
      default: return ~64'd1;
    endcase
  endfunction

  // Pairs to run
  logic signed [X_W-1:0] pair_x[$];
  logic signed [Y_W-1:0] pair_y[$];

  task automatic build_pairs();
    if (EXHAUSTIVE) begin
      for (longint unsigned value = 0; value < PAIRS; value++) begin
        pair_x.push_back(X_W'(value >> Y_W));
        pair_y.push_back(Y_W'(value));
      end
    end else begin
      for (int unsigned row = 0; row < CORNERS; row++) begin
        for (int unsigned column = 0; column < CORNERS; column++) begin
          pair_x.push_back(X_W'(corner(X_W, row)));
          pair_y.push_back(Y_W'(corner(Y_W, column)));
        end
      end
      repeat (RANDOM_PAIRS) begin
        pair_x.push_back(X_W'(draw()));
        pair_y.push_back(Y_W'(draw()));
      end
    end
  endtask

  // Enables for the next edge. Segments alternate between full rate, a coin per cycle and runs
  // of up to MAX_RUN cycles per enable, so that either stage holds for several cycles.
  longint unsigned drive_cycle;
  int unsigned     operand_run;
  int unsigned     product_run;
  logic            operand_run_en;
  logic            product_run_en;

  task automatic choose_enables(output logic operand_choice, output logic product_choice);
    case ((drive_cycle / SEGMENT_CYCLES) % 3)
      0: begin
        operand_choice = 1'b1;
        product_choice = 1'b1;
      end
      1: begin
        logic [1:0] coins;
        coins = 2'(draw() >> 40);
        operand_choice = coins[0];
        product_choice = coins[1];
      end
      default: begin
        if (operand_run == 0) begin
          operand_run_en = ~operand_run_en;
          operand_run = 1 + int'(draw() % MAX_RUN);
        end
        if (product_run == 0) begin
          product_run_en = ~product_run_en;
          product_run = 1 + int'(draw() % MAX_RUN);
        end
        operand_run--;
        product_run--;
        operand_choice = operand_run_en;
        product_choice = product_run_en;
      end
    endcase
    drive_cycle++;
  endtask

  // Driver. A pair in the operand stage that is overwritten before the product stage takes it
  // is loaded again later, so every pair is compared. Inputs change on the falling edge.
  logic stage_pair;

  initial begin
    longint unsigned next;
    bit loaded;
    logic operand_choice;
    logic product_choice;
    done = 1'b0;
    random_state = SEED;
    drive_cycle = 0;
    operand_run = 0;
    product_run = 0;
    operand_run_en = 1'b0;
    product_run_en = 1'b0;
    operand_en = 1'b0;
    product_en = 1'b0;
    stage_pair = 1'b0;
    x = '0;
    y = '0;
    build_pairs();
    if (longint'(pair_x.size()) != PAIRS) begin
      $display("ERROR %s: %0d pairs built, %0d intended", NAME, pair_x.size(), PAIRS);
      $fatal(1, "FAIL");
    end
    next   = 0;
    loaded = 1'b0;
    while (next < PAIRS) begin
      @(negedge clk);
      choose_enables(operand_choice, product_choice);
      if (product_choice && loaded) begin
        next++;
        loaded = 1'b0;
      end
      x = X_W'(draw());
      y = Y_W'(draw());
      stage_pair = 1'b0;
      if (operand_choice && !loaded && (next < PAIRS)) begin
        x = pair_x[next];
        y = pair_y[next];
        stage_pair = 1'b1;
        loaded = 1'b1;
      end else if (operand_choice) begin
        loaded = 1'b0;
      end
      operand_en = operand_choice;
      product_en = product_choice;
    end
    @(negedge clk);
    operand_en = 1'b0;
    product_en = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    final_checks();
    done = 1'b1;
  end

  // Reference: the operands the operand stage registered, multiplied when the product stage
  // takes them. Captures before the first operand load leave the product unchecked.
  logic signed     [   X_W-1:0] model_x;
  logic signed     [   Y_W-1:0] model_y;
  logic                         model_valid;
  logic                         model_pair;
  logic                         model_taken;
  int unsigned                  model_age;
  logic signed     [PROD_W-1:0] expect_q;
  logic                         expect_valid;
  logic                         expect_new;
  logic                         expect_pair;
  int unsigned                  product_idle;

  // Checks and the cases they saw
  longint unsigned              compares;
  longint unsigned              pairs_checked;
  longint unsigned              hold_compares;
  longint unsigned              held_captures;
  longint unsigned              long_product_holds;
  longint unsigned              overwrites;
  longint unsigned              recaptures;
  longint unsigned              mismatches;

  initial begin
    model_valid = 1'b0;
    model_pair = 1'b0;
    model_taken = 1'b0;
    model_age = 0;
    expect_valid = 1'b0;
    expect_new = 1'b0;
    expect_pair = 1'b0;
    product_idle = 0;
    compares = 0;
    pairs_checked = 0;
    hold_compares = 0;
    held_captures = 0;
    long_product_holds = 0;
    overwrites = 0;
    recaptures = 0;
    mismatches = 0;
    errors = 0;
  end

  always begin
    @(posedge clk);
    if (product_en) begin
      if (expect_valid && (product_idle >= LONG_HOLD)) long_product_holds++;
      expect_q = PROD_W'(longint'(model_x) * longint'(model_y));
      expect_valid = model_valid;
      expect_pair = model_pair && !model_taken;
      expect_new = 1'b1;
      if (model_valid && (model_age >= HELD_AGE)) held_captures++;
      if (model_valid && model_taken) recaptures++;
      model_taken  = 1'b1;
      product_idle = 0;
    end else begin
      expect_new = 1'b0;
      product_idle++;
    end
    if (operand_en) begin
      if (model_valid && !model_taken) overwrites++;
      model_x = x;
      model_y = y;
      model_valid = 1'b1;
      model_pair = stage_pair;
      model_taken = 1'b0;
      model_age = 1;
    end else begin
      model_age++;
    end
  end

  always begin
    @(negedge clk);
    if (expect_valid && !done) begin
      compares++;
      if (!expect_new) hold_compares++;
      if (expect_new && expect_pair) pairs_checked++;
      if (product_q !== expect_q) begin
        mismatches++;
        errors++;
        if (mismatches <= 5) begin
          $display("ERROR %s: product %h, expected %h, at compare %0d", NAME, product_q, expect_q,
                   compares);
        end
      end
    end
  end

  // Counts against what was meant to run
  task automatic require(input string what, input longint unsigned count,
                         input longint unsigned minimum);
    if (count < minimum) begin
      errors++;
      $display("ERROR %s: %s %0d, below %0d", NAME, what, count, minimum);
    end
  endtask

  task automatic final_checks();
    string kind;
    require("pairs checked", pairs_checked, PAIRS);
    if (pairs_checked > PAIRS) begin
      errors++;
      $display("ERROR %s: %0d pairs checked, %0d were driven", NAME, pairs_checked, PAIRS);
    end
    require("compares while the product held", hold_compares, COVER_MIN);
    require("captures of an operand held three cycles", held_captures, COVER_MIN);
    require("product holds of four cycles or more", long_product_holds, COVER_MIN);
    require("operand loads over an untaken pair", overwrites, COVER_MIN);
    require("captures of an operand already taken", recaptures, COVER_MIN);
    if (EXHAUSTIVE) kind = "every pair";
    else kind = "corners and random";
    $display("%s: %0dx%0d into %0d, %0d save levels, %0d pairs (%s), %0d compares, %0d while held",
             NAME, X_W, Y_W, PROD_W, SAVE_LEVELS, pairs_checked, kind, compares, hold_compares);
    $display("%s: held operand %0d, long product holds %0d, overwrites %0d, recaptures %0d", NAME,
             held_captures, long_product_holds, overwrites, recaptures);
    $display("%s: %0d mismatches", NAME, mismatches);
  endtask

endmodule

// Testbench of the QR multiplier alone, with the shipped parameter sets and small exhaustive ones
module tb_qr_mul #(
    parameter bit LIMIT = 1'b0
);

  import lsd_pkg::*;
  import lsd_qr_pkg::*;

  // Widths of the four instances, written as the step and start modules derive them. The scale
  // operand is the constellation step of step_q16 with a sign bit added.
  localparam int unsigned LANE_X_W = A_W;
  localparam int unsigned LANE_Y_W = Q_W;
  localparam int unsigned MISC_X_W = NORM_W + 1;
  localparam int unsigned MISC_Y_W = RSQRT_W + 2;
  localparam int unsigned MISC_PROD_W = MISC_X_W + MISC_Y_W;
  localparam int unsigned MISC_SAVE_LEVELS = 2;
  localparam int unsigned SCALE_W = $bits(step_q16(MOD_QPSK)) + 1;
  localparam int unsigned MUL_U_W = A_W;

  localparam int unsigned RANDOM_PAIRS = 200_000;
  localparam int unsigned SETS = LIMIT ? 2 : 9;
  localparam longint unsigned CYCLE_LIMIT = 4_000_000;

  logic                   clk;
  logic        [SETS-1:0] done;
  int unsigned            errors[SETS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  if (!LIMIT) begin : g_sets
    // Shipped sets
    tb_qr_mul_set #(
        .NAME        ("lane"),
        .X_W         (LANE_X_W),
        .Y_W         (LANE_Y_W),
        .RANDOM_PAIRS(RANDOM_PAIRS),
        .SEED        (64'h1f2e_3d4c_5b6a_7988)
    ) u_lane (
        .clk   (clk),
        .done  (done[0]),
        .errors(errors[0])
    );

    tb_qr_mul_set #(
        .NAME        ("misc_xy"),
        .X_W         (MISC_X_W),
        .Y_W         (MISC_Y_W),
        .PROD_W      (MISC_PROD_W),
        .SAVE_LEVELS (MISC_SAVE_LEVELS),
        .RANDOM_PAIRS(RANDOM_PAIRS),
        .SEED        (64'h0123_4567_89ab_cdef)
    ) u_misc_xy (
        .clk   (clk),
        .done  (done[1]),
        .errors(errors[1])
    );

    tb_qr_mul_set #(
        .NAME        ("misc_uv"),
        .X_W         (A_W),
        .Y_W         (SCALE_W),
        .PROD_W      (PROD_W),
        .RANDOM_PAIRS(RANDOM_PAIRS),
        .SEED        (64'h7777_0000_3333_1111)
    ) u_misc_uv (
        .clk   (clk),
        .done  (done[2]),
        .errors(errors[2])
    );

    tb_qr_mul_set #(
        .NAME        ("start"),
        .X_W         (MUL_U_W + 1),
        .Y_W         (MUL_U_W + 1),
        .PROD_W      (2 * MUL_U_W),
        .RANDOM_PAIRS(RANDOM_PAIRS),
        .SEED        (64'h5eed_0000_0000_0004)
    ) u_start (
        .clk   (clk),
        .done  (done[3]),
        .errors(errors[3])
    );

    // Small sets, every operand pair
    tb_qr_mul_set #(
        .NAME       ("small_0"),
        .X_W        (6),
        .Y_W        (5),
        .SAVE_LEVELS(0),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'h5)
    ) u_small_0 (
        .clk   (clk),
        .done  (done[4]),
        .errors(errors[4])
    );

    tb_qr_mul_set #(
        .NAME       ("small_1"),
        .X_W        (6),
        .Y_W        (5),
        .SAVE_LEVELS(1),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'h6)
    ) u_small_1 (
        .clk   (clk),
        .done  (done[5]),
        .errors(errors[5])
    );

    tb_qr_mul_set #(
        .NAME       ("small_2"),
        .X_W        (6),
        .Y_W        (5),
        .SAVE_LEVELS(2),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'h7)
    ) u_small_2 (
        .clk   (clk),
        .done  (done[6]),
        .errors(errors[6])
    );

    // Even y and a product narrower than the full one, as in the start stage
    tb_qr_mul_set #(
        .NAME       ("small_narrow"),
        .X_W        (6),
        .Y_W        (6),
        .PROD_W     (9),
        .SAVE_LEVELS(1),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'h8)
    ) u_small_narrow (
        .clk   (clk),
        .done  (done[7]),
        .errors(errors[7])
    );

    // y one bit wider than x and even, the widest y the correction word allows
    tb_qr_mul_set #(
        .NAME       ("small_wide_y"),
        .X_W        (5),
        .Y_W        (6),
        .SAVE_LEVELS(2),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'h9)
    ) u_small_wide_y (
        .clk   (clk),
        .done  (done[8]),
        .errors(errors[8])
    );
  end else begin : g_limit
    // Past the limit the +1 of the top Booth digit would land on bit X_W, where the row offsets
    // have a bit. The multiplier refuses these sets at elaboration, which qr_mul_limit checks.
    tb_qr_mul_set #(
        .NAME      ("limit_even_y"),
        .X_W       (6),
        .Y_W       (8),
        .EXHAUSTIVE(1'b1),
        .SEED      (64'ha)
    ) u_limit_even_y (
        .clk   (clk),
        .done  (done[0]),
        .errors(errors[0])
    );

    tb_qr_mul_set #(
        .NAME       ("limit_odd_y"),
        .X_W        (6),
        .Y_W        (7),
        .SAVE_LEVELS(2),
        .EXHAUSTIVE (1'b1),
        .SEED       (64'hb)
    ) u_limit_odd_y (
        .clk   (clk),
        .done  (done[1]),
        .errors(errors[1])
    );
  end

  // Watchdog and verdict
  longint unsigned cycle;

  initial begin
    cycle = 0;
    while (!(&done)) begin
      @(posedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: watchdog, %0d cycles without finishing", cycle);
    end
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int unsigned set = 0; set < SETS; set++) total += errors[set];
    $display("%0d sets finished in %0d cycles", SETS, cycle);
    if (total != 0) $fatal(1, "FAIL: %0d errors", total);
    $display("PASS");
    $finish;
  end

endmodule

// Child order check against a sort of the squared residuals
module tb_child_order;
  import lsd_pkg::*;

  logic signed [B_W-1:0] order_b;
  logic [7:0][19:0] order_rho_odd;
  lsd_mod_e order_modulation;
  logic [15:0][IDX_W-1:0] order_index;
  logic signed [3:0][E_W-1:0] order_e;

  lsd_child_order dut (
      .order_b(order_b),
      .order_rho_odd(order_rho_odd),
      .order_modulation(order_modulation),
      .order_index(order_index),
      .order_e(order_e)
  );

  int errors = 0;
  int cases = 0;

  // Reference: ascending e^2, lower index first on a tie
  task automatic check(input int b, input int rho, input lsd_mod_e modulation);
    int points;
    longint key[16];
    int order[16];
    int e;
    order_b = B_W'(b);
    order_modulation = modulation;
    for (int i = 0; i < 8; i++) order_rho_odd[i] = 20'(rho * (2 * i + 1));
    #1;
    points = 2 << int'(modulation);
    for (int x = 0; x < points; x++) begin
      e = b - rho * (2 * x - (points - 1));
      key[x] = longint'(e) * longint'(e) * 32 + longint'(x);
      order[x] = x;
    end
    for (int i = 1; i < points; i++) begin
      for (int j = i; j > 0 && key[order[j-1]] > key[order[j]]; j--) begin
        int swap;
        swap = order[j];
        order[j] = order[j-1];
        order[j-1] = swap;
      end
    end
    cases++;
    for (int n = 0; n < points; n++) begin
      if (int'(order_index[n]) != order[n]) begin
        if (errors < 10)
          $display(
              "mismatch: b=%0d rho=%0d mod=%0d position %0d index %0d expected %0d",
              b,
              rho,
              modulation,
              n,
              order_index[n],
              order[n]
          );
        errors++;
      end
      if (n < 4 && n < points) begin
        e = b - rho * (2 * order[n] - (points - 1));
        if (int'($signed(order_e[n])) != e) begin
          if (errors < 10)
            $display(
                "mismatch: b=%0d rho=%0d mod=%0d residual %0d is %0d expected %0d",
                b,
                rho,
                modulation,
                n,
                $signed(
                    order_e[n]
                ),
                e
            );
          errors++;
        end
      end
    end
  endtask

  initial begin
    void'($urandom(7));

    // Every offset, midpoint and point on a small grid, all modulations
    for (int m = 0; m < 4; m++) begin
      for (int rho = 0; rho < 12; rho++) begin
        for (int b = -(16 * rho + 3); b <= 16 * rho + 3; b++) begin
          check(b, rho, lsd_mod_e'(m));
        end
      end
    end

    // Realistic magnitudes, |rho s| below 27 and |b| within 17 bits
    for (int n = 0; n < 40000; n++) begin
      int m;
      int rho;
      int b;
      m   = int'($urandom_range(3, 0));
      rho = int'($urandom_range(55296 / ((2 << m) - 1), 0));
      b   = int'($urandom_range(131071, 0)) - 65536;
      if (n % 4 == 0) b = rho * (2 * int'($urandom_range((2 << m) - 2, 0)) - (2 << m) + 2);
      if (n % 4 == 1) b = rho * (2 * int'($urandom_range((2 << m) - 1, 0)) - (2 << m) + 1);
      if (b > 65535) b = 65535;
      if (b < -65536) b = -65536;
      check(b, rho, lsd_mod_e'(m));
    end

    if (errors != 0) begin
      $display("FAIL: %0d mismatches in %0d cases", errors, cases);
      $fatal(1);
    end
    $display("PASS: %0d cases", cases);
    $finish;
  end
endmodule

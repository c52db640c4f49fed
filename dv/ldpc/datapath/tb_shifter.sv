// Read and write shifters against the circulant's definition, every Z and every shift
module tb_shifter;
  import lsd_ldpc_pkg::*;

  localparam int ROWS_PER_SHIFT = 8;

  length_e length;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] unshift;
  app_row_t row;
  app_row_t rotated;
  app_row_t restored;

  lsd_ldpc_shifter #(
      .WIDTH(APP_W)
  ) dut_read (
      .length  (length),
      .shift   (shift),
      .data_in (row),
      .data_out(rotated)
  );

  lsd_ldpc_shifter #(
      .WIDTH(APP_W)
  ) dut_write (
      .length  (length),
      .shift   (unshift),
      .data_in (rotated),
      .data_out(restored)
  );

  int errors;
  int checks;

  initial begin
    int seed;
    length_e lengths[3];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checks  = 0;
    lengths = '{LENGTH_648, LENGTH_1296, LENGTH_1944};

    foreach (lengths[l]) begin
      int z;

      length = lengths[l];
      z = (l + 1) * 27;
      for (int s = 0; s < z; s++) begin
        for (int n = 0; n < ROWS_PER_SHIFT; n++) begin
          // Every lane random, so lanes Z to 80 of the input must be ignored
          for (int r = 0; r < Z_MAX; r++) begin
            row[r] = app_t'($urandom);
          end
          shift   = SHIFT_W'(s);
          unshift = SHIFT_W'((z - s) % z);
          #1;
          for (int r = 0; r < Z_MAX; r++) begin
            app_t expected;
            app_t expected_back;

            // Row r of the circulant meets bit (r + s) mod Z of its block column
            expected = (r < z) ? row[(r+s)%z] : '0;
            expected_back = (r < z) ? row[r] : '0;
            if (rotated[r] !== expected || restored[r] !== expected_back) begin
              if (errors < 10) begin
                $display(
                    "Z %0d shift %0d lane %0d: rotated %0d expected %0d, back %0d expected %0d", z,
                    s, r, rotated[r], expected, restored[r], expected_back);
              end
              errors++;
            end
            checks++;
          end
        end
      end
    end

    $display("%0d lane checks", checks);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

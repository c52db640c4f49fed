// APP memories and hard decisions against a testbench copy: loads, update writes with the hard
// decision change flag, the read port and the hard decision read port
module tb_app_mem #(
    parameter int NUM_CYCLES = 20000
);
  import lsd_ldpc_pkg::*;

  logic clk;
  logic load_valid;
  logic load_slot;
  logic [COLUMN_W-1:0] load_column;
  llr_row_t load_row;
  logic read_valid;
  logic read_slot;
  logic [COLUMN_W-1:0] read_column;
  app_row_t read_row;
  logic update_valid;
  logic update_slot;
  logic [COLUMN_W-1:0] update_column;
  app_row_t update_row;
  bit_row_t update_lanes;
  logic update_changed;
  logic bits_slot;
  logic [COLUMN_W-1:0] bits_column;
  // Only the row of the read column is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  bit_rows_t bits_row;
  /* verilator lint_on UNUSEDSIGNAL */

  lsd_ldpc_app_mem dut (
      .clk           (clk),
      .load_valid    (load_valid),
      .load_slot     (load_slot),
      .load_column   (load_column),
      .load_row      (load_row),
      .read_valid    (read_valid),
      .read_slot     (read_slot),
      .read_column   (read_column),
      .read_row      (read_row),
      .update_valid  (update_valid),
      .update_slot   (update_slot),
      .update_column (update_column),
      .update_row    (update_row),
      .update_lanes  (update_lanes),
      .update_changed(update_changed),
      .bits_slot     (bits_slot),
      .bits_column   (bits_column),
      .bits_row      (bits_row)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  app_row_t app[SLOTS_PER_CORE][BLOCK_COLUMNS];
  bit_row_t hard[SLOTS_PER_CORE][BLOCK_COLUMNS];
  bit written[SLOTS_PER_CORE][BLOCK_COLUMNS];

  int errors;
  int reads;
  int bit_reads;
  int updates;
  int changes;

  initial begin
    int seed;
    bit expect_read;
    app_row_t read_expected;
    bit expect_bits;
    bit_row_t bits_expected;
    bit expect_change;
    bit change_expected;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    reads = 0;
    bit_reads = 0;
    updates = 0;
    changes = 0;
    expect_read = 1'b0;
    expect_bits = 1'b0;
    expect_change = 1'b0;
    load_valid = 1'b0;
    read_valid = 1'b0;
    update_valid = 1'b0;
    for (int s = 0; s < SLOTS_PER_CORE; s++) begin
      for (int c = 0; c < BLOCK_COLUMNS; c++) written[s][c] = 1'b0;
    end

    repeat (NUM_CYCLES) begin
      int lanes;

      @(negedge clk);

      // Results of the last cycle's reads and update
      if (expect_read) begin
        reads++;
        if (read_row !== read_expected) begin
          if (errors < 10) $display("%0t: APP row differs", $time);
          errors++;
        end
      end
      if (expect_bits) begin
        bit_reads++;
        if (bits_row[0] !== bits_expected) begin
          if (errors < 10) $display("%0t: hard decision row differs", $time);
          errors++;
        end
      end
      if (expect_change) begin
        if (update_changed !== change_expected) begin
          if (errors < 10) begin
            $display("%0t: change flag %0d, expected %0d", $time, update_changed, change_expected);
          end
          errors++;
        end
      end

      // Loads, update writes and reads. A read never meets a write of its own word, and a load
      // and an update never share a slot.
      load_valid  = $urandom_range(0, 2) == 0;
      load_slot   = 1'($urandom_range(0, 1));
      load_column = COLUMN_W'($urandom_range(0, BLOCK_COLUMNS - 1));
      for (int r = 0; r < Z_MAX; r++) load_row[r] = llr_t'($urandom_range(0, 254) - 127);

      update_slot = 1'($urandom_range(0, 1));
      update_column = COLUMN_W'($urandom_range(0, BLOCK_COLUMNS - 1));
      update_valid = $urandom_range(0, 1) == 0 && written[update_slot][update_column] &&
          !(load_valid && load_slot == update_slot);
      // Mostly the old signs with a few lanes flipped, so that a change is the exception
      lanes = $urandom_range(Z_MAX / 3, Z_MAX);
      for (int r = 0; r < Z_MAX; r++) begin
        if (hard[update_slot][update_column][r] ^ ($urandom_range(0, 200) == 0)) begin
          update_row[r] = -app_t'($urandom_range(1, APP_MAX));
        end else begin
          update_row[r] = app_t'($urandom_range(0, APP_MAX));
        end
        update_lanes[r] = r < lanes;
      end

      read_valid  = $urandom_range(0, 1) == 0;
      read_slot   = 1'($urandom_range(0, 1));
      read_column = COLUMN_W'($urandom_range(0, BLOCK_COLUMNS - 1));
      if ((load_valid && load_slot == read_slot && load_column == read_column) ||
          (update_valid && update_slot == read_slot && update_column == read_column) ||
          !written[read_slot][read_column]) begin
        read_valid = 1'b0;
      end
      bits_slot   = 1'($urandom_range(0, 1));
      bits_column = COLUMN_W'($urandom_range(0, BLOCK_COLUMNS - 1));

      @(posedge clk);
      expect_read = read_valid;
      if (read_valid) read_expected = app[read_slot][read_column];
      expect_bits   = written[bits_slot][bits_column];
      bits_expected = hard[bits_slot][bits_column];
      expect_change = update_valid;
      if (update_valid) begin
        bit_row_t new_bits;
        for (int r = 0; r < Z_MAX; r++) new_bits[r] = update_row[r][APP_W-1];
        change_expected = |((new_bits ^ hard[update_slot][update_column]) & update_lanes);
        if (change_expected) changes++;
        updates++;
        app[update_slot][update_column]  = update_row;
        hard[update_slot][update_column] = new_bits;
      end
      if (load_valid) begin
        for (int r = 0; r < Z_MAX; r++) begin
          app[load_slot][load_column][r]  = app_t'(load_row[r]);
          hard[load_slot][load_column][r] = load_row[r] < 0;
        end
        written[load_slot][load_column] = 1'b1;
      end
    end

    $display("%0d APP reads, %0d hard decision reads, %0d updates, %0d with a change", reads,
             bit_reads, updates, changes);
    if (errors != 0 || changes == 0 || changes == updates) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

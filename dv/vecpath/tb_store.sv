// Channel store against a testbench memory, with reads at II = 1 and freezes at every phase
module tb_store #(
    parameter int STORE_DEPTH = 64,
    parameter int NUM_CYCLES  = 40000
);
  import lsd_pkg::*;

  localparam int ADDR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam int NUM_COVER = 6;

  logic clk;
  logic rst_n;
  logic advance;
  logic flush;

  logic [1:0] bank_clear;
  logic qr_wr_valid;
  lsd_store_wr_t qr_wr;
  logic err_dup;

  logic store_rd_valid;
  logic store_rd_bank;
  logic [SUB_W-1:0] store_rd_subcarrier;
  logic store_valid;
  lsd_chan_entry_t store_entry;
  logic store_loaded;

  lsd_chan_store #(
      .STORE_DEPTH(STORE_DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            ({STORE_LEAVES{advance}}),
      .flush              (flush),
      .bank_clear         (bank_clear),
      .qr_wr_valid        (qr_wr_valid),
      .qr_wr              (qr_wr),
      .err_dup            (err_dup),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_valid        (store_valid),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Testbench memory
  lsd_chan_entry_t memory[2][STORE_DEPTH];
  bit written[2][STORE_DEPTH];
  bit flag[2][STORE_DEPTH];

  // Expected read pipeline, advanced like the store's own registers
  typedef struct {
    bit valid;
    bit known;
    bit loaded;
    lsd_chan_entry_t entry;
  } read_t;

  read_t expect_s1;
  read_t expect_out;
  bit expect_dup;

  int errors;
  int reads;
  int data_checks;
  int dups;
  int clears;
  int flushes;
  int clear_writes;
  int mode;
  int flush_left;

  // Freeze cover: frozen cycles after a read (0, 1, 2 or more) and whether the next advance
  // cycle reads again
  int cover_count[NUM_COVER];
  bit after_read;
  int frozen_after_read;

  function automatic lsd_chan_entry_t random_entry();
    lsd_chan_entry_t value;
    for (int i = 0; i < CHAN_ENTRY_W; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic bit random_advance(input int mode_select);
    case (mode_select)
      0: return 1'b1;
      1: return ($urandom_range(99) < 50);
      2: return ($urandom_range(99) < 85);
      default: return ($urandom_range(99) < 25);
    endcase
  endfunction

  task automatic check_outputs();
    if (store_valid !== expect_out.valid) begin
      errors++;
      $display("ERROR %0t: store_valid %b, expected %b", $time, store_valid, expect_out.valid);
    end else if (expect_out.valid) begin
      if (store_loaded !== expect_out.loaded) begin
        errors++;
        $display("ERROR %0t: loaded %b, expected %b", $time, store_loaded, expect_out.loaded);
      end
      if (expect_out.known) begin
        data_checks++;
        if (store_entry !== expect_out.entry) begin
          errors++;
          $display("ERROR %0t: entry differs from the memory", $time);
        end
      end
    end
    if (err_dup !== expect_dup) begin
      errors++;
      $display("ERROR %0t: err_dup %b, expected %b", $time, err_dup, expect_dup);
    end
  endtask

  initial begin
    int seed;
    bit fire;
    bit next_advance;
    bit next_read;
    bit next_bank;
    int bank;
    logic [SUB_W-1:0] index;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    reads = 0;
    data_checks = 0;
    dups = 0;
    clears = 0;
    flushes = 0;
    clear_writes = 0;
    mode = 0;
    flush_left = 0;
    after_read = 0;
    frozen_after_read = 0;
    for (int b = 0; b < NUM_COVER; b++) cover_count[b] = 0;
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < STORE_DEPTH; s++) begin
        written[b][s] = 0;
        flag[b][s] = 0;
      end
    end
    expect_s1 = '{default: 0};
    expect_out = '{default: 0};
    expect_dup = 0;

    rst_n = 1'b0;
    advance = 1'b1;
    flush = 1'b0;
    bank_clear = '0;
    qr_wr_valid = 1'b0;
    qr_wr = '0;
    store_rd_valid = 1'b0;
    store_rd_bank = 1'b0;
    store_rd_subcarrier = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(posedge clk);

      // Outputs of the cycle that ends here
      check_outputs();

      // Model of this edge
      fire = store_rd_valid && advance && !flush;
      if (fire) reads++;

      // Freeze cover
      if (advance && !flush) begin
        if (after_read) begin
          cover_count[(frozen_after_read>2?2 : frozen_after_read)*2+(fire?1 : 0)]++;
        end
        after_read = fire;
        frozen_after_read = 0;
      end else if (after_read) begin
        frozen_after_read++;
      end
      if (flush) after_read = 0;

      if (flush) begin
        expect_s1.valid  = 0;
        expect_out.valid = 0;
      end else if (advance) begin
        expect_out = expect_s1;
        if (fire) begin
          expect_s1.valid  = 1;
          expect_s1.known  = written[store_rd_bank][ADDR_W'(store_rd_subcarrier)];
          expect_s1.loaded = flag[store_rd_bank][ADDR_W'(store_rd_subcarrier)];
          expect_s1.entry  = memory[store_rd_bank][ADDR_W'(store_rd_subcarrier)];
        end else begin
          expect_s1.valid = 0;
        end
      end

      if (qr_wr_valid && bank_clear[qr_wr.bank]) clear_writes++;
      expect_dup = qr_wr_valid && flag[qr_wr.bank][ADDR_W'(qr_wr.subcarrier)] && !bank_clear[qr_wr.bank];
      if (expect_dup) dups++;
      for (int b = 0; b < 2; b++) begin
        if (bank_clear[b]) begin
          clears++;
          for (int s = 0; s < STORE_DEPTH; s++) flag[b][s] = 0;
        end
      end
      if (qr_wr_valid) begin
        memory[qr_wr.bank][ADDR_W'(qr_wr.subcarrier)] = qr_wr.entry;
        written[qr_wr.bank][ADDR_W'(qr_wr.subcarrier)] = 1;
        flag[qr_wr.bank][ADDR_W'(qr_wr.subcarrier)] = 1;
      end

      // Stimulus for the next cycle
      if (cycle % 300 == 0) mode = $urandom_range(3);
      next_advance = random_advance(mode);
      advance <= next_advance;

      if (flush_left > 0) begin
        flush_left--;
        flush <= (flush_left != 0);
      end else if ($urandom_range(999) == 0) begin
        flushes++;
        flush_left = 1 + $urandom_range(2);
        flush <= 1'b1;
      end

      // The read request moves on like the dispatcher's register, in advance cycles only
      next_read = store_rd_valid;
      next_bank = store_rd_bank;
      if (advance || !store_rd_valid) begin
        next_read = (mode == 0 || cycle % 97 < 60) ? 1'b1 : ($urandom_range(99) < 40);
        next_bank = 1'($urandom_range(1));
        store_rd_valid <= next_read;
        store_rd_bank <= next_bank;
        store_rd_subcarrier <= SUB_W'($urandom_range(STORE_DEPTH - 1));
      end

      // A write never meets a read of its bank
      bank_clear <= ($urandom_range(199) == 0) ? 2'(1 << $urandom_range(1)) : 2'b00;
      if ($urandom_range(99) < 35) begin
        bank = $urandom_range(1);
        if (next_read && next_advance && bank == int'(next_bank)) bank = 1 - bank;
        if (next_read && next_advance && bank == int'(next_bank)) begin
          qr_wr_valid <= 1'b0;
        end else begin
          index = SUB_W'($urandom_range(STORE_DEPTH - 1));
          qr_wr_valid <= 1'b1;
          qr_wr.bank <= 1'(bank);
          qr_wr.subcarrier <= index;
          qr_wr.entry <= random_entry();
        end
      end else begin
        qr_wr_valid <= 1'b0;
      end
    end

    $display("store: %0d reads, %0d data checks, %0d duplicates, %0d clears, %0d flushes", reads,
             data_checks, dups, clears, flushes);
    $display("store: %0d writes in the cycle of their bank's clear", clear_writes);
    $display(
        "freeze cover (frozen cycles 0/1/2+ after a read, next read no/yes): %0d %0d %0d %0d %0d %0d",
        cover_count[0], cover_count[1], cover_count[2], cover_count[3], cover_count[4],
        cover_count[5]);
    for (int b = 0; b < NUM_COVER; b++) begin
      if (cover_count[b] == 0) begin
        errors++;
        $display("ERROR freeze cover bin %0d not hit", b);
      end
    end
    if (data_checks == 0 || dups == 0 || clears == 0 || flushes == 0 || clear_writes == 0) begin
      errors++;
      $display("ERROR a feature was not exercised");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

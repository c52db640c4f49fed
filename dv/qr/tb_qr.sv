// Testbench of the QR unit against the model's store entries
module tb_qr;

  import lsd_pkg::*;

  localparam int unsigned KIND_MATRIX = 0;
  localparam int unsigned KIND_MARKER = 1;
  localparam int unsigned KIND_FLUSH = 2;
  localparam int unsigned LATENCY_LIMIT = 112;
  localparam int unsigned FRAME = 16;
  localparam int unsigned DRAIN_CYCLES = 400;

  logic          clk;
  logic          rst_n;
  logic          flush;
  logic          qr_in_valid;
  logic          qr_in_ready;
  lsd_qr_in_t    qr_in;
  logic          qr_wr_valid;
  lsd_store_wr_t qr_wr;
  logic          qr_done_valid;
  logic          qr_done_bank;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  lsd_qr dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .qr_in_valid  (qr_in_valid),
      .qr_in_ready  (qr_in_ready),
      .qr_in        (qr_in),
      .qr_wr_valid  (qr_wr_valid),
      .qr_wr        (qr_wr),
      .qr_done_valid(qr_done_valid),
      .qr_done_bank (qr_done_bank)
  );

  // Stimulus and expected results
  int unsigned                              items;
  int unsigned                              stim_kind   [$];
  int unsigned                              stim_gap    [$];
  logic            [$bits(lsd_qr_in_t)-1:0] stim_word   [$];
  int unsigned                              expect_kind [$];
  logic                                     expect_bank [$];
  logic            [             SUB_W-1:0] expect_sub  [$];
  lsd_chan_entry_t                          expect_entry[$];

  task automatic load_files();
    string stim_path;
    string expect_path;
    int stim_file;
    int expect_file;
    int unsigned kind;
    int unsigned gap;
    logic [$bits(lsd_qr_in_t)-1:0] word;
    int unsigned number;
    logic bank;
    logic [SUB_W-1:0] sub;
    lsd_chan_entry_t entry;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $fatal(1, "FAIL: +stim= and +expect= are required");
    end
    stim_file   = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if ((stim_file == 0) || (expect_file == 0)) $fatal(1, "FAIL: cannot open the vector files");
    while ($fscanf(
        stim_file, "%d %d %h", kind, gap, word
    ) == 3) begin
      stim_kind.push_back(kind);
      stim_gap.push_back(gap);
      stim_word.push_back(word);
      if ($fscanf(expect_file, "%d %d %d %h %h", number, kind, bank, sub, entry) != 5) begin
        $fatal(1, "FAIL: expect file is shorter than the stimulus");
      end
      if ((number != stim_kind.size() - 1) || (kind != stim_kind[number])) begin
        $fatal(1, "FAIL: expect line %0d does not match the stimulus", number);
      end
      expect_kind.push_back(kind);
      expect_bank.push_back(bank);
      expect_sub.push_back(sub);
      expect_entry.push_back(entry);
    end
    if (!$feof(stim_file))
      $fatal(1, "FAIL: unparsed stimulus line after item %0d", stim_kind.size());
    $fclose(stim_file);
    $fclose(expect_file);
    items = stim_kind.size();
    if (items == 0) $fatal(1, "FAIL: no stimulus");
  endtask

  // Cycle count and results
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     matrices_checked;
  int unsigned     markers_checked;
  int unsigned     dropped;
  int unsigned     rate_checked;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     marker_latency_max;
  int unsigned     expected_outputs;
  int unsigned     in_flight          [$];
  longint unsigned in_flight_cycle    [$];
  bit              driving_done;

  initial begin
    cycle = 0;
    errors = 0;
    matrices_checked = 0;
    markers_checked = 0;
    dropped = 0;
    rate_checked = 0;
    latency_min = '1;
    latency_max = 0;
    marker_latency_max = 0;
    expected_outputs = 0;
    driving_done = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    qr_in_valid = 1'b0;
    qr_in = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // Driver
  initial begin
    longint unsigned last_accept;
    bit previous_matrix;
    load_files();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    last_accept = cycle;
    previous_matrix = 1'b0;
    @(negedge clk);
    for (int unsigned number = 0; number < items; number++) begin
      // Inputs change on the falling edge, the unit samples them on the rising one
      repeat (stim_gap[number]) @(negedge clk);
      if (stim_kind[number] == KIND_FLUSH) begin
        flush = 1'b1;
        repeat (int'(stim_word[number])) @(negedge clk);
        flush = 1'b0;
        previous_matrix = 1'b0;
        continue;
      end
      qr_in_valid = 1'b1;
      qr_in       = lsd_qr_in_t'(stim_word[number]);
      do @(posedge clk); while (!(qr_in_valid && qr_in_ready));
      in_flight.push_back(number);
      in_flight_cycle.push_back(cycle);
      expected_outputs++;
      // Presented right after the previous acceptance, so it must enter one frame later
      if (previous_matrix && (stim_gap[number] == 0)) begin
        rate_checked++;
        if (cycle - last_accept != longint'(FRAME)) begin
          fail($sformatf(
               "item %0d entered %0d cycles after the previous one, not %0d",
               number,
               cycle - last_accept,
               FRAME
               ));
        end
      end
      last_accept = cycle;
      previous_matrix = 1'b1;
      @(negedge clk);
      qr_in_valid = 1'b0;
      qr_in       = '0;
    end
    driving_done = 1'b1;
  end

  // Monitor
  always begin
    @(posedge clk);
    if (rst_n && qr_wr_valid) begin
      if (in_flight.size() == 0) begin
        fail("store write with nothing in flight");
      end else begin
        int unsigned number;
        int unsigned latency;
        number  = in_flight.pop_front();
        latency = int'(cycle - in_flight_cycle.pop_front());
        matrices_checked++;
        if (expect_kind[number] != KIND_MATRIX) begin
          fail($sformatf("store write where item %0d, a marker, was due", number));
        end else begin
          if (qr_wr.bank != expect_bank[number] || qr_wr.subcarrier != expect_sub[number]) begin
            fail($sformatf(
                 "item %0d written to bank %0d subcarrier %0d, expected %0d %0d",
                 number,
                 qr_wr.bank,
                 qr_wr.subcarrier,
                 expect_bank[number],
                 expect_sub[number]
                 ));
          end
          if (qr_wr.entry != expect_entry[number]) begin
            fail($sformatf(
                 "item %0d entry\n  got      %h\n  expected %h",
                 number,
                 qr_wr.entry,
                 expect_entry[number]
                 ));
          end
        end
        if (latency > LATENCY_LIMIT) fail($sformatf("item %0d latency %0d", number, latency));
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
    end
    if (rst_n && qr_done_valid) begin
      if (in_flight.size() == 0) begin
        fail("marker done with nothing in flight");
      end else begin
        int unsigned number;
        int unsigned latency;
        number  = in_flight.pop_front();
        latency = int'(cycle - in_flight_cycle.pop_front());
        markers_checked++;
        if (expect_kind[number] != KIND_MARKER) begin
          fail($sformatf("marker done where matrix %0d was due", number));
        end else if (qr_done_bank != expect_bank[number]) begin
          fail($sformatf("marker %0d done for bank %0d", number, qr_done_bank));
        end
        if (latency > marker_latency_max) marker_latency_max = latency;
      end
    end
    if (flush) begin
      dropped += in_flight.size();
      in_flight.delete();
      in_flight_cycle.delete();
    end
  end

  // End of test
  initial begin
    wait (driving_done);
    for (int unsigned wait_cycles = 0; wait_cycles < DRAIN_CYCLES; wait_cycles++) begin
      @(posedge clk);
      if (in_flight.size() == 0) break;
    end
    repeat (2 * FRAME) @(posedge clk);
    if (in_flight.size() != 0) fail($sformatf("%0d items never left", in_flight.size()));
    if (matrices_checked + markers_checked + dropped != expected_outputs) begin
      fail($sformatf(
           "%0d outputs and %0d dropped for %0d accepted items",
           matrices_checked + markers_checked,
           dropped,
           expected_outputs
           ));
    end
    if (matrices_checked == 0 || markers_checked == 0 || rate_checked == 0) begin
      fail("the run checked no matrix, marker or rate");
    end
    $display("matrices %0d, markers %0d, dropped by flush %0d, rate checks %0d", matrices_checked,
             markers_checked, dropped, rate_checked);
    $display("latency from acceptance to store write %0d to %0d cycles (limit %0d)", latency_min,
             latency_max, LATENCY_LIMIT);
    $display("marker latency up to %0d cycles", marker_latency_max);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200000;
    wait (cycle == longint'(limit));
    $fatal(1, "FAIL: time-out after %0d cycles", limit);
  end

endmodule

// Testbench of the decoder's input unit, with models of the job table, the dispatch and the cores
module tb_input;
  import lsd_ldpc_pkg::*;

  parameter int unsigned NUM_CORES = 2;
  // Every offered beat must be taken in its cycle once the first codeword has been copied
  parameter bit PACE = 1'b0;
  // Every offered beat must be taken in its cycle, from the first
  parameter bit FULL_RATE = 1'b0;
  parameter int unsigned RELEASE_MAX = 60;
  // Cycles before a run that stopped making progress is failed
  parameter int unsigned TIMEOUT = 4_000_000;

  localparam int unsigned SLOTS = SLOTS_PER_CORE * NUM_CORES;
  localparam int unsigned SLOT_W = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // High from cycle 1 after reset, as the reset rule counts cycles: cycle 0 is the first whose
  // closing edge samples rst_n high, and tready is low in it
  logic out_of_reset = 1'b0;
  logic regs_flush = 1'b0;

  always #5 clk = ~clk;

  // Unit ports
  logic s_axis_llr_tvalid = 1'b0;
  logic s_axis_llr_tready;
  logic [IN_DATA_W-1:0] s_axis_llr_tdata = '0;
  logic s_axis_llr_tlast = 1'b0;
  logic [IN_USER_W-1:0] s_axis_llr_tuser = '0;
  logic [JOB_W-1:0] input_regs_job;
  job_entry_t regs_input_entry;
  logic input_regs_framing_error;
  logic input_regs_config_error;
  logic input_regs_open;
  logic input_regs_holding;
  logic dispatch_input_free;
  logic [SLOT_W-1:0] dispatch_input_slot;
  logic input_dispatch_claim;
  item_meta_t input_dispatch_meta;
  logic [NUM_CORES-1:0] input_core_load_valid;
  logic input_core_load_slot;
  logic [COLUMN_W-1:0] input_core_load_column;
  llr_row_t input_core_load_row;
  logic [NUM_CORES-1:0] input_core_start_valid;
  logic input_core_start_slot;
  decode_cfg_t input_core_start_cfg;

  lsd_ldpc_input #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_flush              (regs_flush),
      .s_axis_llr_tvalid       (s_axis_llr_tvalid),
      .s_axis_llr_tready       (s_axis_llr_tready),
      .s_axis_llr_tdata        (s_axis_llr_tdata),
      .s_axis_llr_tlast        (s_axis_llr_tlast),
      .s_axis_llr_tuser        (s_axis_llr_tuser),
      .input_regs_job          (input_regs_job),
      .regs_input_entry        (regs_input_entry),
      .input_regs_framing_error(input_regs_framing_error),
      .input_regs_config_error (input_regs_config_error),
      .input_regs_open         (input_regs_open),
      .input_regs_holding      (input_regs_holding),
      .dispatch_input_free     (dispatch_input_free),
      .dispatch_input_slot     (dispatch_input_slot),
      .input_dispatch_claim    (input_dispatch_claim),
      .input_dispatch_meta     (input_dispatch_meta),
      .input_core_load_valid   (input_core_load_valid),
      .input_core_load_slot    (input_core_load_slot),
      .input_core_load_column  (input_core_load_column),
      .input_core_load_row     (input_core_load_row),
      .input_core_start_valid  (input_core_start_valid),
      .input_core_start_slot   (input_core_start_slot),
      .input_core_start_cfg    (input_core_start_cfg)
  );

  // Expected items
  typedef struct {
    bit          marker;
    int unsigned job;
    int unsigned length;
    int unsigned rate;
    int unsigned info_bits;
    bit          end_of_job;
    bit          framing_error;
    bit          config_error;
    int unsigned limit;
    bit          early_stop;
    int unsigned row_base;
  } item_t;

  item_t items[$];
  llr_row_t rows[$];
  int unsigned expected_items;
  int unsigned expected_framing;
  int unsigned expected_config;
  int errors = 0;

  task automatic read_expected(string path);
    int fd;
    int code;
    string kind;
    item_t item;
    llr_row_t row;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "expected file ends without its count line");
      if (kind == "N") begin
        code = $fscanf(fd, "%d %d %d", expected_items, expected_framing, expected_config);
        break;
      end
      item = '{default: 0};
      if (kind == "M") begin
        item.marker = 1'b1;
        item.end_of_job = 1'b1;
        code = $fscanf(fd, "%d %d %d", item.job, item.framing_error, item.config_error);
      end else if (kind == "C") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            item.job,
            item.length,
            item.rate,
            item.info_bits,
            item.end_of_job,
            item.limit,
            item.early_stop
        );
        item.row_base = rows.size();
        for (int unsigned r = 0; r < BLOCK_COLUMNS; r++) begin
          code = $fscanf(fd, " R %h", row);
          if (code != 1) $fatal(1, "short row list in %s", path);
          rows.push_back(row);
        end
      end else begin
        $fatal(1, "unknown line '%s' in %s", kind, path);
      end
      items.push_back(item);
    end
    $fclose(fd);
    if (items.size() != expected_items) $fatal(1, "item count line disagrees with the items");
  endtask

  // Job table
  job_entry_t table_q[NUM_JOBS];
  assign regs_input_entry = table_q[input_regs_job];

  // Dispatch model: a slot is released some cycles after its start, or after its claim for a marker
  logic [SLOTS-1:0] busy_q = '0;
  logic [SLOTS-1:0] loading_q = '0;
  int unsigned release_q[SLOTS];
  int unsigned slot_item_q[SLOTS];
  logic [BLOCK_COLUMNS-1:0] loaded_q[SLOTS];
  llr_row_t slot_rows_q[SLOTS][BLOCK_COLUMNS];
  int unsigned fill_q = 0;
  int unsigned claimed = 0;
  int unsigned started = 0;
  int unsigned framing_count = 0;
  int unsigned config_count = 0;
  bit copied_once = 1'b0;

  logic hold = 1'b0;

  assign dispatch_input_free = !busy_q[fill_q] && !hold;
  assign dispatch_input_slot = SLOT_W'(fill_q);

  // A stimulus line can fix the delay for the claims after it, 0 going back to random delays
  int unsigned fixed_release = 0;

  function automatic int unsigned release_delay();
    if (fixed_release != 0) return fixed_release;
    return (RELEASE_MAX == 0) ? 1 : $urandom_range(1, RELEASE_MAX);
  endfunction

  task automatic check_claim();
    item_t item;
    if (claimed >= items.size()) begin
      $error("claim of an unexpected item %0d", claimed);
      errors++;
      return;
    end
    item = items[claimed];
    if (input_dispatch_meta.marker != item.marker || input_dispatch_meta.job != JOB_W'(item.job) ||
        input_dispatch_meta.end_of_job != item.end_of_job ||
        input_dispatch_meta.framing_error != item.framing_error ||
        input_dispatch_meta.config_error != item.config_error ||
        (!item.marker && (input_dispatch_meta.info_bits != BIT_INDEX_W'(item.info_bits) ||
         input_dispatch_meta.code != code_t'({2'(item.length), 2'(item.rate)})))) begin
      $error("item %0d: claim %p, expected %p", claimed, input_dispatch_meta, item);
      errors++;
    end
  endtask

  task automatic check_start(int unsigned slot);
    item_t item;
    item = items[slot_item_q[slot]];
    if (loaded_q[slot] != '1) begin
      $error("item %0d started with rows %h loaded", slot_item_q[slot], loaded_q[slot]);
      errors++;
    end
    if (input_core_start_cfg.code != code_t'({2'(item.length), 2'(item.rate)}) ||
        input_core_start_cfg.limit != ITER_W'(item.limit) ||
        input_core_start_cfg.early_stop != item.early_stop) begin
      $error("item %0d: start configuration %p", slot_item_q[slot], input_core_start_cfg);
      errors++;
    end
    for (int unsigned r = 0; r < BLOCK_COLUMNS; r++) begin
      if (slot_rows_q[slot][r] != rows[item.row_base+r]) begin
        $error("item %0d row %0d:\n got      %h\n expected %h", slot_item_q[slot], r,
               slot_rows_q[slot][r], rows[item.row_base+r]);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && regs_flush) begin
      busy_q <= '0;
      loading_q <= '0;
    end
    // The register block counts in every cycle, a flush cycle included
    if (rst_n) begin
      framing_count <= framing_count + int'(input_regs_framing_error);
      config_count  <= config_count + int'(input_regs_config_error);
    end
    if (rst_n && !regs_flush) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (busy_q[s] && !loading_q[s] && release_q[s] != 0) begin
          release_q[s] <= release_q[s] - 1;
          if (release_q[s] == 1) busy_q[s] <= 1'b0;
        end
      end

      if (input_dispatch_claim) begin
        if (busy_q[fill_q]) begin
          $error("claim of busy slot %0d", fill_q);
          errors++;
        end
        check_claim();
        busy_q[fill_q] <= 1'b1;
        loading_q[fill_q] <= !input_dispatch_meta.marker;
        release_q[fill_q] <= release_delay();
        slot_item_q[fill_q] <= claimed;
        loaded_q[fill_q] <= '0;
        fill_q <= (fill_q + 1) % SLOTS;
        claimed <= claimed + 1;
      end

      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (input_core_load_valid[c]) begin
          automatic int unsigned slot = int'(input_core_load_slot) * NUM_CORES + c;
          if (!loading_q[slot] || loaded_q[slot][input_core_load_column]) begin
            $error("load of column %0d into slot %0d that does not take it",
                   input_core_load_column, slot);
            errors++;
          end
          loaded_q[slot][input_core_load_column] <= 1'b1;
          slot_rows_q[slot][input_core_load_column] <= input_core_load_row;
        end
        if (input_core_start_valid[c]) begin
          automatic int unsigned slot = int'(input_core_start_slot) * NUM_CORES + c;
          if (!loading_q[slot]) begin
            $error("start of slot %0d that holds no codeword", slot);
            errors++;
          end else begin
            check_start(slot);
          end
          loading_q[slot] <= 1'b0;
          started <= started + 1;
          copied_once <= 1'b1;
        end
      end
    end
  end

  // tready is low only while two complete codewords wait for their copy, in a FLUSH cycle and in
  // reset. Two exceptions are allowed: while six or more items wait for their slots, counted from
  // the handshake of the beat that completes each (the unit knows when they are claimed, and the
  // bench counts those of the beats taken in the three cycles before), and in a job whose
  // codewords may be three beats or shorter, from its first beat until three cycles after its
  // last, while one of its beats is in flight.
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned ITEMS_MAX = 3;
  localparam int unsigned SHORT_LIMIT = 97;
  int unsigned held = 0;
  // Items of the beats taken in each of the three cycles before, newest first
  int unsigned flight[3] = '{0, 0, 0};
  int unsigned queue_low_cycles = 0;
  int unsigned short_low_cycles = 0;
  int unsigned first_cycle_beats = 0;
  bit beat_completes = 1'b0;
  int unsigned beat_items = 0;
  bit queue_short;
  bit port_short = 1'b0;
  bit beat_short;
  int unsigned since_short = 100;

  function automatic bit may_be_short(job_entry_t entry);
    code_t code;
    code = '{length: entry.length, rate: entry.rate};
    return int'(entry.shorten_base) + SHORT_LIMIT >= code_k(
        code
    ) && int'(entry.puncture_base) + SHORT_LIMIT >= code_n(
        code
    ) - code_k(
        code
    );
  endfunction

  // Cycles of the error counts. The count of an error is made in cycle h + 4, where h is the
  // handshake of the beat that reveals it, and a second framing error of the beat in h + 5. The
  // framing counts go one a cycle in order, so a count whose cycle an earlier one took comes a
  // cycle later. A flush cycle drops every count not yet made.
  int unsigned cycle = 0;
  int unsigned beat_framing = 0;
  int unsigned beat_config = 0;
  int unsigned framing_due[$];
  int unsigned config_due[$];
  int unsigned framing_late = 0;
  int count_errors = 0;
  bit show_beats;
  int unsigned beats_taken = 0;

  initial show_beats = $test$plusargs("show_beats");

  always @(posedge clk) begin
    bit framing_expected;
    bit config_expected;
    if (rst_n && out_of_reset) begin
      framing_expected = 1'b0;
      config_expected  = 1'b0;
      if (regs_flush) begin
        framing_due.delete();
        config_due.delete();
      end else begin
        if (framing_due.size() != 0 && framing_due[0] <= cycle) begin
          framing_expected = 1'b1;
          if (framing_due[0] < cycle) framing_late++;
          void'(framing_due.pop_front());
        end
        if (config_due.size() != 0 && config_due[0] <= cycle) begin
          config_expected = 1'b1;
          if (config_due[0] < cycle) begin
            $error("configuration error due in cycle %0d not counted", config_due[0]);
            count_errors++;
          end
          void'(config_due.pop_front());
        end
      end
      if (input_regs_framing_error != framing_expected) begin
        $error("framing error count %0d in cycle %0d, expected %0d", input_regs_framing_error,
               cycle, framing_expected);
        count_errors++;
      end
      if (input_regs_config_error != config_expected) begin
        $error("configuration error count %0d in cycle %0d, expected %0d", input_regs_config_error,
               cycle, config_expected);
        count_errors++;
      end
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        if (beat_framing >= 1) framing_due.push_back(cycle + 4);
        if (beat_framing >= 2) framing_due.push_back(cycle + 5);
        if (beat_config >= 1) config_due.push_back(cycle + 4);
        if (show_beats) begin
          $display("beat %0d taken in cycle %0d, occupancy %0d", beats_taken, cycle,
                   dut.occupancy_q);
        end
        beats_taken++;
      end
      if (show_beats && dut.buffer_input_push) begin
        $display("codeword into the item queue in cycle %0d", cycle);
      end
      if (show_beats && regs_flush) $display("flush in cycle %0d", cycle);
    end
    if (rst_n && out_of_reset) cycle <= cycle + 1;
    else if (rst_n) cycle <= 1;
  end

  // The buffer's write queue never has to drop a row
  localparam int unsigned WRITE_QUEUE = 4;
  int port_errors = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  always @(posedge clk) begin
    int unsigned queued;
    if (rst_n && !out_of_reset && s_axis_llr_tready) begin
      $error("tready high in cycle 0 after reset");
      port_errors++;
    end
    if (rst_n && out_of_reset) begin
      queue_short = int'(dut.occupancy_q) + flight[0] + flight[1] + flight[2] >
          QUEUE_DEPTH - ITEMS_MAX;
      if (!regs_flush && held < 2 && !s_axis_llr_tready) begin
        if (queue_short) begin
          queue_low_cycles++;
        end else if (port_short || since_short <= 3) begin
          short_low_cycles++;
        end else begin
          $error("tready low with %0d complete codewords held", held);
          port_errors++;
        end
      end
      if (s_axis_llr_tready && queue_short) begin
        $error("tready high while six or more items wait for their slots");
        port_errors++;
      end
      if (since_short < 100) since_short++;
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        beat_short = s_axis_llr_tuser[IN_USER_W-1] ?
            may_be_short(table_q[s_axis_llr_tuser[JOB_W-1:0]]) : port_short;
        if (s_axis_llr_tuser[IN_USER_W-1]) port_short = beat_short;
        if (beat_short) since_short = 1;
      end
      flight[2] = flight[1];
      flight[1] = flight[0];
      flight[0] = (s_axis_llr_tvalid && s_axis_llr_tready) ? beat_items : 0;
      if (regs_flush) begin
        held = 0;
        port_short = 1'b0;
        flight = '{0, 0, 0};
      end else begin
        if (s_axis_llr_tvalid && s_axis_llr_tready && beat_completes) held++;
        if (input_core_start_valid != '0) held--;
      end

      queued = $countones(dut.u_buffer.queue_now_valid[WRITE_QUEUE-1:1]) +
          $countones(dut.u_buffer.new_valid);
      if (queued > WRITE_QUEUE) begin
        $error("%0d rows for a write queue of %0d", queued, WRITE_QUEUE);
        port_errors++;
      end

      // A row taken into the assembly or read by the copy has no write still waiting
      for (int unsigned i = 0; i < WRITE_QUEUE; i++) begin
        if (dut.u_buffer.queue_now_valid[i] && i > 0 && dut.u_buffer.shift &&
            dut.u_buffer.merge_repeat_q &&
            dut.u_buffer.queue_now[i].half == dut.u_buffer.pair_half_q &&
            dut.u_buffer.queue_now[i].row == dut.u_buffer.row_q) begin
          $error("row %0d entered the assembly before its write", dut.u_buffer.row_q);
          port_errors++;
        end
        if (dut.u_buffer.queue_now_valid[i] && dut.u_buffer.copy_read &&
            dut.u_buffer.queue_now[i].half == dut.u_buffer.copy_half_q &&
            dut.u_buffer.queue_now[i].row == dut.u_buffer.copy_read_q) begin
          $error("row %0d copied before its write", dut.u_buffer.copy_read_q);
          port_errors++;
        end
      end
    end
  end

  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $fatal(1, "FAIL: no end after %0d cycles, %0d of %0d items claimed", TIMEOUT, claimed,
           expected_items);
  end

  // Stimulus
  task automatic run_stimulus(string path);
    int fd;
    int code;
    string kind;
    int unsigned index;
    int unsigned fields[11];
    int unsigned gap;
    int unsigned last;
    int unsigned first;
    int unsigned job;
    int unsigned completes;
    int unsigned count;
    int unsigned framing;
    int unsigned config_errors;
    logic [IN_DATA_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "stimulus ends without its end line");
      if (kind == "E") break;
      if (kind == "W") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d",
            index,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9],
            fields[10]
        );
        table_q[index] = '{
            length: length_e'(fields[0]),
            rate: rate_e'(fields[1]),
            limit: ITER_W'(fields[2]),
            early_stop: fields[3][0],
            codewords: COUNT_W'(fields[4]),
            shorten_base: COUNT_W'(fields[5]),
            shorten_extra: COUNT_W'(fields[6]),
            puncture_base: COUNT_W'(fields[7]),
            puncture_extra: COUNT_W'(fields[8]),
            repeat_base: COUNT_W'(fields[9]),
            repeat_extra: COUNT_W'(fields[10])
        };
      end else if (kind == "B") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %h",
            gap,
            last,
            first,
            job,
            completes,
            count,
            framing,
            config_errors,
            data
        );
        repeat (gap) @(negedge clk);
        s_axis_llr_tvalid = 1'b1;
        s_axis_llr_tdata  = data;
        s_axis_llr_tlast  = last[0];
        s_axis_llr_tuser  = {first[0], JOB_W'(job)};
        beat_completes    = completes[0];
        beat_items        = count;
        beat_framing      = framing;
        beat_config       = config_errors;
        // tready is sampled once it has settled after the falling edge. A beat offered in cycle 0
        // after reset waits, and is taken in cycle 1.
        #1;
        if (!out_of_reset) begin
          first_cycle_beats++;
          @(negedge clk);
          #1;
          if (!s_axis_llr_tready) begin
            $error("beat offered in cycle 0 not taken in cycle 1");
            errors++;
          end
        end
        if ((FULL_RATE || PACE && copied_once) && !s_axis_llr_tready) begin
          $error("beat not taken in the cycle it was offered");
          errors++;
        end
        while (!s_axis_llr_tready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_axis_llr_tvalid = 1'b0;
        s_axis_llr_tdata  = '0;
        s_axis_llr_tlast  = 1'b0;
        s_axis_llr_tuser  = '0;
        beat_completes    = 1'b0;
        beat_items        = 0;
        beat_framing      = 0;
        beat_config       = 0;
      end else if (kind == "P") begin
        code = $fscanf(fd, "%d", fixed_release);
      end else if (kind == "G") begin
        // FLUSH with the write's access phase the given number of cycles after the last beat's
        // handshake, so FLUSH is set in the cycle after that
        code = $fscanf(fd, "%d", gap);
        repeat (gap) @(negedge clk);
        regs_flush = 1'b1;
        @(negedge clk);
        regs_flush = 1'b0;
        hold = 1'b0;
      end else if (kind == "H") begin
        code = $fscanf(fd, "%d", index);
        while (claimed != index || loading_q != '0) @(negedge clk);
        hold = 1'b1;
      end else if (kind == "F") begin
        repeat (60) @(negedge clk);
        regs_flush = 1'b1;
        @(negedge clk);
        regs_flush = 1'b0;
        hold = 1'b0;
      end else begin
        $fatal(1, "unknown line '%s' in %s", kind, path);
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string stimulus;
    string expected;

    if (!$value$plusargs("stimulus=%s", stimulus)) $fatal(1, "no +stimulus=");
    if (!$value$plusargs("expected=%s", expected)) $fatal(1, "no +expected=");
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_input.vcd");
      $dumpvars(0, tb_input);
    end
    read_expected(expected);
    for (int unsigned j = 0; j < NUM_JOBS; j++) table_q[j] = '0;

    // A falling edge, so that the asynchronous reset acts before the first clock edge
    #1 rst_n = 1'b0;

    repeat (5) @(negedge clk);
    #1;
    if (s_axis_llr_tready) begin
      $error("tready high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;

    run_stimulus(stimulus);

    while (claimed < expected_items || loading_q != '0) @(negedge clk);
    repeat (20) @(negedge clk);

    if (claimed != expected_items) begin
      $error("%0d items claimed, %0d expected", claimed, expected_items);
      errors++;
    end
    if (framing_count != expected_framing || config_count != expected_config) begin
      $error("counted %0d framing and %0d configuration errors, expected %0d and %0d",
             framing_count, config_count, expected_framing, expected_config);
      errors++;
    end
    if (input_regs_open || input_regs_holding) begin
      $error("input still open or holding at the end");
      errors++;
    end
    $display("%0d items, %0d codewords copied, %0d framing and %0d configuration errors", claimed,
             started, framing_count, config_count);
    $display("%0d cycles of tready low for item queue room, %0d in jobs of short codewords",
             queue_low_cycles, short_low_cycles);
    $display("%0d beats offered in cycle 0 after reset", first_cycle_beats);
    if (framing_due.size() != 0 || config_due.size() != 0) begin
      $error("%0d framing and %0d configuration error counts still due at the end",
             framing_due.size(), config_due.size());
      errors++;
    end
    $display("%0d framing error counts a cycle late behind an earlier count", framing_late);
    errors += port_errors + count_errors;
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

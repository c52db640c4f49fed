// LDPC core testbench: plays a planned case on the core's ports and checks every done cycle,
// status and hard decision against the expected file
module tb_lsd_ldpc_core;
  import lsd_ldpc_pkg::*;

  localparam int unsigned MAX_CODEWORDS = 256;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned MAX_ERRORS = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic load_valid = 1'b0;
  logic load_slot = 1'b0;
  logic [COLUMN_W-1:0] load_column = '0;
  llr_row_t load_row = '0;
  logic start_valid = 1'b0;
  logic start_slot = 1'b0;
  decode_cfg_t start_cfg = '0;
  logic done_valid;
  logic done_slot;
  decode_status_t done_status;
  logic read_slot = 1'b0;
  logic [COLUMN_W-1:0] read_column = '0;
  bit_rows_t read_bits;

  lsd_ldpc_core dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .input_core_load_valid(load_valid),
      .input_core_load_slot(load_slot),
      .input_core_load_column(load_column),
      .input_core_load_row(load_row),
      .input_core_start_valid(start_valid),
      .input_core_start_slot(start_slot),
      .input_core_start_cfg(start_cfg),
      .core_dispatch_done_valid(done_valid),
      .core_dispatch_done_slot(done_slot),
      .core_dispatch_done_status(done_status),
      .output_core_read_slot(read_slot),
      .output_core_read_column(read_column),
      .core_output_read_bits(read_bits)
  );

  initial forever #5 clk = ~clk;

  // Planned port activity, in cycle order
  typedef struct {
    int       cycle;
    byte      kind;
    int       slot;
    int       column;
    int       code;
    int       limit;
    int       early_stop;
    int       id;
    llr_row_t row;
  } action_t;

  // Expected result of one codeword
  typedef struct {
    int       slot;
    int       code;
    int       z;
    int       done;
    int       criterion;
    int       iterations;
    bit_row_t bits[BLOCK_COLUMNS];
    bit       reported;
    bit       late;
  } codeword_t;

  action_t   actions                 [             $];
  codeword_t codewords               [ MAX_CODEWORDS];
  int        num_codewords = 0;
  int        end_cycle = -1;
  int        errors = 0;
  int        cycle = -1;
  int        active                  [SLOTS_PER_CORE] = '{-1, -1};
  int        reads_checked = 0;
  int        rows_checked = 0;
  int        zero_rows_checked = 0;
  int        dones_checked = 0;
  string     test_name = "ldpc_core";

  function automatic string code_name(int code);
    int z;
    z = (code / 4 == 0) ? 27 : (code / 4 == 1) ? 54 : 81;
    case (code % 4)
      0: return $sformatf("%0d_1_2", 24 * z);
      1: return $sformatf("%0d_2_3", 24 * z);
      2: return $sformatf("%0d_3_4", 24 * z);
      default: return $sformatf("%0d_5_6", 24 * z);
    endcase
  endfunction

  task automatic fail(input int id, input string expected, input string got);
    if (errors < MAX_ERRORS) begin
      if (id >= 0) begin
        $display("FAIL test=%s cycle=%0d codeword=%0d code=%s slot=%0d expected: %s got: %s",
                 test_name, cycle, id, code_name(codewords[id].code), codewords[id].slot, expected,
                 got);
      end else begin
        $display("FAIL test=%s cycle=%0d expected: %s got: %s", test_name, cycle, expected, got);
      end
    end
    errors++;
  endtask

  task automatic fatal(input string message);
    $display("FAIL test=%s: %s", test_name, message);
    $fatal(1);
  endtask

  // Files
  task automatic read_stimulus(input string path);
    int fd;
    int count;
    int value;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) fatal($sformatf("cannot open %s", path));
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      action_t action;
      action = '{default: 0, row: '0};
      action.kind = byte'(kind.getc(0));
      case (kind)
        "L": begin
          count = $fscanf(fd, "%d %d %d", action.cycle, action.slot, action.column);
          if (count != 3) fatal("short load line");
          for (int lane = 0; lane < int'(Z_MAX); lane++) begin
            if ($fscanf(fd, "%d", value) != 1) fatal("short load row");
            if (value < -LLR_MAX || value > LLR_MAX)
              fatal($sformatf("LLR %0d out of range", value));
            action.row[lane] = llr_t'(value);
          end
        end
        "S": begin
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d",
              action.cycle,
              action.slot,
              action.code,
              action.limit,
              action.early_stop,
              action.id
          );
          if (count != 6) fatal("short start line");
        end
        "R": begin
          count = $fscanf(fd, "%d %d %d %d", action.cycle, action.slot, action.column, action.id);
          if (count != 4) fatal("short read line");
        end
        "F": begin
          if ($fscanf(fd, "%d", action.cycle) != 1) fatal("short flush line");
        end
        "E": begin
          if ($fscanf(fd, "%d", end_cycle) != 1) fatal("short end line");
          continue;
        end
        default: fatal($sformatf("unknown stimulus line %s", kind));
      endcase
      if (actions.size() > 0 && action.cycle < actions[$].cycle) fatal("stimulus out of order");
      actions.push_back(action);
    end
    $fclose(fd);
    if (end_cycle < 0 || actions.size() == 0) fatal($sformatf("no stimulus in %s", path));
  endtask

  task automatic read_expected(input string path);
    int fd;
    int id;
    int column;
    string kind;
    bit_row_t bits;
    fd = $fopen(path, "r");
    if (fd == 0) fatal($sformatf("cannot open %s", path));
    if ($fscanf(fd, "%s %d", kind, num_codewords) != 2 || kind != "N") fatal("no count line");
    if (num_codewords <= 0 || num_codewords > int'(MAX_CODEWORDS)) fatal("codeword count");
    while ($fscanf(
        fd, "%s %d", kind, id
    ) == 2) begin
      if (id < 0 || id >= num_codewords) fatal($sformatf("codeword %0d out of range", id));
      if (kind == "C") begin
        codeword_t c;
        c = codewords[id];
        if ($fscanf(
                fd, "%d %d %d %d %d %d", c.slot, c.code, c.z, c.done, c.criterion, c.iterations
            ) != 6) begin
          fatal("short codeword line");
        end
        c.reported = 1'b0;
        c.late = 1'b0;
        codewords[id] = c;
      end else if (kind == "B") begin
        if ($fscanf(fd, "%d %h", column, bits) != 2) fatal("short bits line");
        if (column < 0 || column >= int'(BLOCK_COLUMNS)) fatal("column out of range");
        codewords[id].bits[column] = bits;
      end else begin
        fatal($sformatf("unknown expected line %s", kind));
      end
    end
    $fclose(fd);
  endtask

  // Outputs of the current cycle
  int pending_read_id = -1;
  int pending_read_column = 0;

  task automatic check_outputs();
    // Done report
    if (done_valid) begin
      int slot;
      int id;
      slot = int'(done_slot);
      id   = active[slot];
      if (id < 0) begin
        fail(-1, $sformatf("no done on slot %0d", slot), "done");
      end else begin
        codeword_t c;
        c = codewords[id];
        dones_checked++;
        if (c.done != cycle) begin
          fail(id, $sformatf("done at cycle %0d", c.done), $sformatf("done at cycle %0d", cycle));
        end
        if (int'(done_status.criterion) != c.criterion ||
            int'(done_status.iterations) != c.iterations) begin
          fail(id, $sformatf("criterion %0d iterations %0d", c.criterion, c.iterations), $sformatf(
               "criterion %0d iterations %0d", done_status.criterion, done_status.iterations));
        end
        codewords[id].reported = 1'b1;
        active[slot] = -1;
      end
    end

    // A done that is overdue is reported once, and again when it comes
    for (int slot = 0; slot < int'(SLOTS_PER_CORE); slot++) begin
      int id;
      id = active[slot];
      if (id >= 0 && !codewords[id].late && codewords[id].done >= 0 &&
          cycle > codewords[id].done) begin
        codewords[id].late = 1'b1;
        fail(id, $sformatf("done at cycle %0d", codewords[id].done), "no done yet");
      end
    end

    // Hard decisions of the read in the previous cycle, all five rows. Row r holds column
    // column + r, and a row past the last column reads zero in every lane.
    if (pending_read_id >= 0) begin
      codeword_t c;
      c = codewords[pending_read_id];
      reads_checked++;
      for (int r = 0; r < int'(BITS_READ_ROWS); r++) begin
        int column;
        column = pending_read_column + r;
        if (column >= int'(BLOCK_COLUMNS)) begin
          zero_rows_checked++;
          if (read_bits[r] !== '0) begin
            fail(pending_read_id, $sformatf(
                 "row %0d of the read of column %0d (past column %0d) zero",
                 r,
                 pending_read_column,
                 BLOCK_COLUMNS - 1
                 ), $sformatf("%h", read_bits[r]));
          end
          continue;
        end
        rows_checked++;
        for (int lane = 0; lane < c.z; lane++) begin
          if (read_bits[r][lane] !== c.bits[column][lane]) begin
            fail(pending_read_id, $sformatf(
                 "row %0d of the read of column %0d: bit %0d (column %0d lane %0d) = %0d",
                 r,
                 pending_read_column,
                 c.z * column + lane,
                 column,
                 lane,
                 c.bits[column][lane]
                 ), $sformatf("%0d", read_bits[r][lane]));
            break;
          end
        end
      end
      pending_read_id = -1;
    end
  endtask

  // Inputs of the current cycle
  task automatic drive_inputs();
    bit flushing;
    load_valid  = 1'b0;
    start_valid = 1'b0;
    flush       = 1'b0;
    flushing    = 1'b0;
    while (actions.size() > 0 && actions[0].cycle == cycle) begin
      action_t action;
      action = actions.pop_front();
      case (action.kind)
        "L": begin
          if (load_valid) fatal($sformatf("two loads in cycle %0d", cycle));
          load_valid  = 1'b1;
          load_slot   = 1'(action.slot);
          load_column = COLUMN_W'(action.column);
          load_row    = action.row;
        end
        "S": begin
          if (start_valid) fatal($sformatf("two starts in cycle %0d", cycle));
          if (codewords[action.id].slot != action.slot) fatal("start slot differs from expected");
          start_valid = 1'b1;
          start_slot = 1'(action.slot);
          start_cfg.code.length = length_e'(action.code / 4);
          start_cfg.code.rate = rate_e'(action.code % 4);
          start_cfg.limit = ITER_W'(action.limit);
          start_cfg.early_stop = action.early_stop != 0;
          active[action.slot] = action.id;
        end
        "R": begin
          read_slot = 1'(action.slot);
          read_column = COLUMN_W'(action.column);
          pending_read_id = action.id;
          pending_read_column = action.column;
        end
        "F": begin
          flush = 1'b1;
          flushing = 1'b1;
        end
        default: fatal("bad action");
      endcase
    end

    // A flush drops every codeword in flight, and one started in its cycle
    if (flushing) begin
      for (int slot = 0; slot < int'(SLOTS_PER_CORE); slot++) begin
        int id;
        id = active[slot];
        if (id >= 0 && codewords[id].done >= 0) begin
          fail(id, $sformatf("done at cycle %0d", codewords[id].done), "flushed before it");
        end
        active[slot] = -1;
      end
    end
  endtask

  // Cycle watchdog, on its own count of clock edges
  int clocks;

  always @(posedge clk) begin
    clocks <= rst_n ? clocks + 1 : 0;
    if (end_cycle >= 0 && clocks > end_cycle + int'(WATCHDOG)) begin
      fatal($sformatf("watchdog after %0d cycles", clocks));
    end
  end

  initial begin
    string stimulus;
    string expected;
    if (!$value$plusargs("stimulus=%s", stimulus)) fatal("no +stimulus");
    if (!$value$plusargs("expected=%s", expected)) fatal("no +expected");
    void'($value$plusargs("test=%s", test_name));
    read_stimulus(stimulus);
    read_expected(expected);

    // Reset, then cycle 0 starts at the first rising edge with rst_n high
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle <= end_cycle; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_outputs();
      drive_inputs();
    end

    // Every codeword with a done was reported
    for (int id = 0; id < num_codewords; id++) begin
      if (codewords[id].done >= 0 && !codewords[id].reported) begin
        fail(id, $sformatf("done at cycle %0d", codewords[id].done), "no done");
      end
    end
    if (actions.size() != 0) fail(-1, "every action played", "actions left");
    if (rows_checked == 0 || zero_rows_checked == 0) fail(-1, "rows and zero rows read", "none");
    if (errors != 0) begin
      $display("FAIL test=%s: %0d errors, %0d dones and %0d reads checked", test_name, errors,
               dones_checked, reads_checked);
      $fatal(1);
    end
    $display(
        "PASS test=%s: %0d codewords, %0d dones and %0d reads checked (%0d rows, %0d past the last column) in %0d cycles",
        test_name, num_codewords, dones_checked, reads_checked, rows_checked, zero_rows_checked,
        end_cycle + 1);
    $finish;
  end

endmodule

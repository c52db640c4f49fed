// Datapath driven cycle by cycle with the reads and writes of the core schedule, against the
// iteration results and hard decisions of the bit-true model
module tb_datapath;
  import lsd_ldpc_pkg::*;

  logic clk;
  logic rst_n;
  logic flush;
  logic seq_datapath_read_valid;
  read_issue_t seq_datapath_read;
  logic seq_datapath_write_valid;
  write_issue_t seq_datapath_write;
  logic datapath_seq_result_valid;
  iteration_result_t datapath_seq_result;
  logic core_datapath_load_valid;
  logic core_datapath_load_slot;
  logic [COLUMN_W-1:0] core_datapath_load_column;
  llr_row_t core_datapath_load_row;
  logic core_datapath_bits_slot;
  logic [COLUMN_W-1:0] core_datapath_bits_column;
  // Only the row of the read column is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  bit_rows_t datapath_core_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  lsd_ldpc_datapath dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .seq_datapath_read_valid  (seq_datapath_read_valid),
      .seq_datapath_read        (seq_datapath_read),
      .seq_datapath_write_valid (seq_datapath_write_valid),
      .seq_datapath_write       (seq_datapath_write),
      .datapath_seq_result_valid(datapath_seq_result_valid),
      .datapath_seq_result      (datapath_seq_result),
      .core_datapath_load_valid (core_datapath_load_valid),
      .core_datapath_load_slot  (core_datapath_load_slot),
      .core_datapath_load_column(core_datapath_load_column),
      .core_datapath_load_row   (core_datapath_load_row),
      .core_datapath_bits_slot  (core_datapath_bits_slot),
      .core_datapath_bits_column(core_datapath_bits_column),
      .datapath_core_bits       (datapath_core_bits)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors;
  int results;
  int held;
  int bit_rows;
  int flushes;

  initial begin
    string path;
    string kind;
    int fd;
    int cycle;
    int line_cycle;
    int end_cycle;
    int fields[14];
    logic [Z_MAX*LLR_W-1:0] load_word;
    logic [Z_MAX-1:0] bits_word;
    bit have_line;
    bit result_due;
    bit result_slot;
    bit result_criterion;
    bit bits_due;
    bit_row_t bits_expected;

    errors = 0;
    results = 0;
    held = 0;
    bit_rows = 0;
    flushes = 0;
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus=");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    rst_n = 1'b0;
    flush = 1'b0;
    seq_datapath_read_valid = 1'b0;
    seq_datapath_write_valid = 1'b0;
    core_datapath_load_valid = 1'b0;
    core_datapath_bits_slot = 1'b0;
    core_datapath_bits_column = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    have_line = $fscanf(fd, "%s %d", kind, line_cycle) == 2;
    end_cycle = -1;
    bits_due = 1'b0;
    cycle = 0;
    while (end_cycle < 0 || cycle < end_cycle) begin
      @(negedge clk);

      // Outputs of this cycle
      if (bits_due) begin
        bit_rows++;
        if (datapath_core_bits[0] !== bits_expected) begin
          if (errors < 10) $display("cycle %0d: hard decisions differ from the model", cycle);
          errors++;
        end
      end

      // Inputs of this cycle
      seq_datapath_read_valid = 1'b0;
      seq_datapath_write_valid = 1'b0;
      core_datapath_load_valid = 1'b0;
      flush = 1'b0;
      result_due = 1'b0;
      bits_due = 1'b0;
      while (have_line && line_cycle == cycle) begin
        case (kind)
          "L": begin
            void'($fscanf(fd, "%d %d %h", fields[0], fields[1], load_word));
            core_datapath_load_valid = 1'b1;
            core_datapath_load_slot = fields[0][0];
            core_datapath_load_column = COLUMN_W'(fields[1]);
            core_datapath_load_row = load_word;
          end
          "R": begin
            for (int f = 0; f < 13; f++) void'($fscanf(fd, "%d", fields[f]));
            seq_datapath_read_valid = 1'b1;
            seq_datapath_read.slot = fields[0][0];
            seq_datapath_read.code.length = length_e'(fields[1]);
            seq_datapath_read.code.rate = rate_e'(fields[2]);
            seq_datapath_read.layer = LAYER_W'(fields[3]);
            seq_datapath_read.position = POSITION_W'(fields[4]);
            seq_datapath_read.edge_index = EDGE_W'(fields[5]);
            seq_datapath_read.column = COLUMN_W'(fields[6]);
            seq_datapath_read.shift = SHIFT_W'(fields[7]);
            seq_datapath_read.set = SET_W'(fields[8]);
            seq_datapath_read.first = fields[9][0];
            seq_datapath_read.last = fields[10][0];
            seq_datapath_read.iteration_last = fields[11][0];
            seq_datapath_read.first_iteration = fields[12][0];
          end
          "W": begin
            for (int f = 0; f < 10; f++) void'($fscanf(fd, "%d", fields[f]));
            seq_datapath_write_valid = 1'b1;
            seq_datapath_write.slot = fields[0][0];
            seq_datapath_write.code.length = length_e'(fields[1]);
            seq_datapath_write.code.rate = rate_e'(fields[2]);
            seq_datapath_write.position = POSITION_W'(fields[3]);
            seq_datapath_write.column = COLUMN_W'(fields[4]);
            seq_datapath_write.shift = SHIFT_W'(fields[5]);
            seq_datapath_write.set = SET_W'(fields[6]);
            seq_datapath_write.last = fields[7][0];
            seq_datapath_write.iteration_last = fields[8][0];
          end
          "B": begin
            void'($fscanf(fd, "%d %d %h", fields[0], fields[1], bits_word));
            core_datapath_bits_slot = fields[0][0];
            core_datapath_bits_column = COLUMN_W'(fields[1]);
            bits_expected = bits_word;
            bits_due = 1'b1;
          end
          "E": begin
            void'($fscanf(fd, "%d %d", fields[0], fields[1]));
            result_due = 1'b1;
            result_slot = fields[0][0];
            result_criterion = fields[1][0];
          end
          "F": begin
            flush = 1'b1;
            flushes++;
          end
          "X": begin
            end_cycle = line_cycle;
          end
          default: $fatal(1, "unknown stimulus line %s", kind);
        endcase
        have_line = $fscanf(fd, "%s %d", kind, line_cycle) == 2;
      end

      // Iteration results, exactly in the cycles of the schedule. A flush drops the result of its
      // own cycle, so we look after the inputs have settled.
      #1;
      if (datapath_seq_result_valid != result_due) begin
        if (errors < 10) begin
          $display("cycle %0d: result valid %0d, expected %0d", cycle, datapath_seq_result_valid,
                   result_due);
        end
        errors++;
      end else if (result_due) begin
        results++;
        if (result_criterion) held++;
        if (datapath_seq_result.slot != result_slot ||
            datapath_seq_result.criterion != result_criterion) begin
          if (errors < 10) begin
            $display("cycle %0d: result slot %0d criterion %0d, expected slot %0d criterion %0d",
                     cycle, datapath_seq_result.slot, datapath_seq_result.criterion, result_slot,
                     result_criterion);
          end
          errors++;
        end
      end
      cycle++;
    end

    $display("%0d cycles, %0d results (%0d held), %0d rows of hard decisions, %0d flushes", cycle,
             results, held, bit_rows, flushes);
    if (errors != 0 || results == 0 || held == 0 || bit_rows == 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

bind lsd_ldpc_datapath lsd_ldpc_datapath_checker datapath_checker (.*);

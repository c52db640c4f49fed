// Testbench of lsd_root against root lists written by the bit-true model
module lsd_root_tb;
  import lsd_pkg::*;

  localparam int unsigned LAST_AGE = 11;

  typedef struct {
    lsd_mod_e modulation;
    logic [3:0] k;
    logic signed [Z_W-1:0] z_top;
    logic signed [Z_W-1:0] z_next;
    logic signed [R_W-1:0] rho;
    int gap;
    int size;
    lsd_entry_t expected[MAX_K];
  } start_t;

  typedef struct {
    int index;
    logic [1:0] tag;
    longint start_cycle;
    lsd_entry_t seen[MAX_K];
    logic [MAX_K-1:0] written;
  } flight_t;

  logic clk;
  logic rst_n;
  logic advance;
  logic flush;
  logic start_valid;
  logic start_slot;
  logic start_buffer;
  lsd_mod_e start_modulation;
  logic [3:0] start_k;
  logic signed [Z_W-1:0] start_z_top;
  logic signed [Z_W-1:0] start_z_next;
  logic signed [R_W-1:0] start_rho;
  logic [1:0] root_wr_valid;
  logic root_wr_slot;
  logic root_wr_buffer;
  logic [1:0][3:0] root_wr_rank;
  lsd_entry_t [1:0] root_wr_entry;

  lsd_root dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .flush(flush),
      .start_valid(start_valid),
      .start_slot(start_slot),
      .start_buffer(start_buffer),
      .start_modulation(start_modulation),
      .start_k(start_k),
      .start_z_top(start_z_top),
      .start_z_next(start_z_next),
      .start_rho(start_rho),
      .root_wr_valid(root_wr_valid),
      .root_wr_slot(root_wr_slot),
      .root_wr_buffer(root_wr_buffer),
      .root_wr_rank(root_wr_rank),
      .root_wr_entry(root_wr_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  start_t starts[$];
  flight_t flights[$];
  longint cycle;
  int offset_of_rank[MAX_K];
  int errors;
  int lists_checked;
  int stall_percent;

  // Stimulus and expected files
  task automatic load(input string stimulus_name, input string expected_name);
    int stimulus;
    int expected;
    int modulation;
    int k;
    int z_top;
    int z_next;
    int rho;
    int gap;
    int size;
    stimulus = $fopen(stimulus_name, "r");
    expected = $fopen(expected_name, "r");
    if (stimulus == 0 || expected == 0)
      $fatal(1, "cannot open %s or %s", stimulus_name, expected_name);
    while ($fscanf(
        stimulus, "%d %d %d %d %d %d %d\n", modulation, k, z_top, z_next, rho, gap, size
    ) == 7) begin
      start_t start;
      if (modulation < 0 || modulation > 3 || k < MIN_K || k > MAX_K || size < 1 || size > MAX_K) begin
        $fatal(1, "start %0d out of range", starts.size());
      end
      start.modulation = lsd_mod_e'(modulation);
      start.k = 4'(k);
      start.z_top = Z_W'(z_top);
      start.z_next = Z_W'(z_next);
      start.rho = R_W'(rho);
      start.gap = gap;
      start.size = size;
      if (int'(start.z_top) != z_top || int'(start.z_next) != z_next || int'(start.rho) != rho) begin
        $fatal(1, "start %0d does not fit the port widths", starts.size());
      end
      for (int r = 0; r < size; r++) begin
        longint ped;
        longint label;
        int b;
        if ($fscanf(expected, "%d %d %d\n", ped, label, b) != 3) begin
          $fatal(1, "expected file ends early at start %0d", starts.size());
        end
        start.expected[r].ped = PED_W'(ped);
        start.expected[r].label = LABEL_W'(label);
        start.expected[r].b = B_W'(b);
        if (longint'(start.expected[r].ped) != ped || longint'(start.expected[r].label) != label ||
            int'(start.expected[r].b) != b) begin
          $fatal(1, "expected node %0d of start %0d does not fit an entry", r, starts.size());
        end
      end
      starts.push_back(start);
    end
    if (!$feof(stimulus))
      $fatal(1, "unparsed line in %s after start %0d", stimulus_name, starts.size());
    $fclose(stimulus);
    $fclose(expected);
  endtask

  // Advance cycles
  always @(posedge clk) begin
    if (rst_n && advance) cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    advance <= ($urandom_range(99) >= stall_percent);
  end

  // Collection of root writes
  initial
    forever begin
      @(posedge clk);
      if (rst_n && advance && !flush) begin
        for (int n = 0; n < 2; n++) begin
          if (root_wr_valid[n])
            collect(root_wr_rank[n], root_wr_entry[n], {root_wr_slot, root_wr_buffer});
        end
        if (flights.size() > 0 && flights[0].written == ~({MAX_K{1'b1}} << starts[flights[0].index].size)) begin
          finish_list();
        end else if (flights.size() > 0 && cycle - flights[0].start_cycle >= longint'(LAST_AGE)) begin
          errors++;
          $display("error: start %0d incomplete %0d cycles after its start", flights[0].index,
                   cycle - flights[0].start_cycle);
          void'(flights.pop_front());
        end
      end
    end

  task automatic collect(input logic [3:0] rank, input lsd_entry_t entry, input logic [1:0] tag);
    int offset;
    if (flights.size() == 0) begin
      errors++;
      $display("error: write of rank %0d with no start in flight", rank);
      return;
    end
    if (tag != flights[0].tag) begin
      errors++;
      $display("error: write tag %b, start %0d has tag %b", tag, flights[0].index, flights[0].tag);
    end
    if (int'(rank) >= starts[flights[0].index].size || flights[0].written[rank]) begin
      errors++;
      $display("error: rank %0d of start %0d out of range or written twice", rank,
               flights[0].index);
      return;
    end
    flights[0].written[rank] = 1'b1;
    flights[0].seen[rank] = entry;

    // Fixed schedule: every rank is written at the same offset from its start
    offset = int'(cycle - flights[0].start_cycle);
    if (offset_of_rank[rank] < 0) offset_of_rank[rank] = offset;
    if (offset != offset_of_rank[rank] || offset > int'(LAST_AGE)) begin
      errors++;
      $display("error: rank %0d of start %0d written %0d cycles after its start, first seen %0d",
               rank, flights[0].index, offset, offset_of_rank[rank]);
    end
  endtask

  task automatic finish_list();
    start_t start;
    start = starts[flights[0].index];
    for (int r = 0; r < start.size; r++) begin
      if (flights[0].seen[r] !== start.expected[r]) begin
        errors++;
        $display(
            "error: start %0d (mod %0d k %0d z %0d rho %0d) rank %0d: ped %0d label %h b %0d, expected ped %0d label %h b %0d",
            flights[0].index, start.modulation, start.k, start.z_top, start.rho, r,
            flights[0].seen[r].ped, flights[0].seen[r].label, flights[0].seen[r].b,
            start.expected[r].ped, start.expected[r].label, start.expected[r].b);
      end
    end
    lists_checked++;
    void'(flights.pop_front());
  endtask

  // One start, held until an advance cycle takes it
  task automatic issue(input int index);
    flight_t flight;
    @(negedge clk);
    start_valid = 1'b1;
    start_slot = 1'(index >> 1);
    start_buffer = 1'(index);
    start_modulation = starts[index].modulation;
    start_k = starts[index].k;
    start_z_top = starts[index].z_top;
    start_z_next = starts[index].z_next;
    start_rho = starts[index].rho;
    @(posedge clk);
    while (!advance) @(posedge clk);
    flight.index = index;
    flight.tag = 2'(index);
    flight.start_cycle = cycle;
    flight.written = '0;
    flights.push_back(flight);
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic idle(input int count);
    int done;
    done = 0;
    while (done < count) begin
      @(posedge clk);
      if (advance) done++;
    end
  endtask

  initial begin
    string stimulus_name;
    string expected_name;
    if (!$value$plusargs("stimulus=%s", stimulus_name)) $fatal(1, "+stimulus= missing");
    if (!$value$plusargs("expected=%s", expected_name)) $fatal(1, "+expected= missing");
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    void'($urandom(1));
    load(stimulus_name, expected_name);

    foreach (offset_of_rank[r]) offset_of_rank[r] = -1;
    errors = 0;
    lists_checked = 0;
    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    start_valid = 1'b0;
    start_slot = 1'b0;
    start_buffer = 1'b0;
    start_modulation = MOD_QPSK;
    start_k = 4'(MIN_K);
    start_z_top = '0;
    start_z_next = '0;
    start_rho = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Back to back at the least spacing ceil(S_1 / 2), with extra gaps from the file
    foreach (starts[index]) begin
      issue(index);
      idle((starts[index].size + 1) / 2 - 1 + starts[index].gap);
    end
    idle(LAST_AGE + 2);

    if (lists_checked != starts.size() || starts.size() == 0) begin
      $display("FAIL: %0d of %0d root lists checked", lists_checked, starts.size());
      $fatal(1);
    end

    // A flush in the middle of a list drops the rest of it
    foreach (starts[index]) begin
      if (starts[index].size == MAX_K) begin
        issue(index);
        idle(5);
        break;
      end
    end
    if (flights.size() != 1 || flights[0].written == '0 || flights[0].written == '1) begin
      $display("FAIL: no list was partly written before the flush");
      $fatal(1);
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    flights.delete();
    idle(LAST_AGE + 2);

    $display("%0d root lists checked, stall %0d%%", lists_checked, stall_percent);
    foreach (offset_of_rank[r])
    $display("rank %0d written %0d cycles after its start", r, offset_of_rank[r]);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

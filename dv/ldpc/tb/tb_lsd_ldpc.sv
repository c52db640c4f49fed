// Top-level testbench of the LDPC decoder: replays a generated case and checks the bit stream
module tb_lsd_ldpc #(
`ifdef LSD_NETLIST
    parameter int unsigned NUM_CORES = `LSD_NUM_CORES
`else
    parameter int unsigned NUM_CORES = 2
`endif
);

  localparam int Slots = 2 * NUM_CORES;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegConfig = 12'h014;
  localparam logic [11:0] RegCountCodewords = 12'h020;
  localparam logic [11:0] RegCountCriterionFail = 12'h024;
  localparam logic [11:0] RegCountFraming = 12'h028;
  localparam logic [11:0] RegCountConfig = 12'h02C;
  localparam logic [11:0] RegUnmapped = 12'h0F0;
  localparam logic [31:0] IdValue = 32'h4C44_5043;

  // Output tuser fields
  localparam int UserCriterion = 12;
  localparam int UserEndOfJob = 17;
  localparam int UserFlushed = 18;

  // Segment end
  localparam int EndNone = 0;
  localparam int EndFlush = 1;
  localparam int EndReset = 2;
  localparam int EndFlushAt = 3;
  localparam int TriggerOutputBeats = 0;
  localparam int TriggerInputBeats = 1;
  localparam int TriggerCycles = 2;

  // How a segment that starts at reset offers its first beat and APB write
  localparam int AtResetNone = 0;
  localparam int AtResetCycle1 = 1;
  localparam int AtResetCycle0 = 2;
  localparam int AtResetInReset = 3;
  localparam int AtResetHeld = 4;

  typedef struct {
    bit program_table;
    int at_reset;
    int end_kind;
    int trigger;
    int trigger_value;
    int wait_cycles;
    bit expect_full;
    int hold;
    int input_beats;
    int output_beats;
    int items;
    int codewords;
    int criterion_fail;
    int framing;
    int config_errors;
    int irq_status;
    // From the model, for a segment that starts at reset
    int beat_taken;
    int access_done;
    bit access_error;
  } segment_t;

  typedef struct {
    bit marker;
    int job;
    int first_beat;
    int beats;
    int last_input_beat;
    int bound;
  } item_t;

  typedef struct {
    longint codewords;
    longint criterion_fail;
    longint framing;
    longint config_errors;
    int irq_status;
  } totals_t;

  // Clock, reset and cycle count. After the power-on fall, rst_n changes only with a nonblocking
  // assignment at a rising clock edge.
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [63:0] cycle;

  // rst_n starts high and falls before the clock starts, so every asynchronous reset sees an edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
  end

  initial begin
    #2ns;
    forever #1.25 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 64'd1;
  end

  // Design ports
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;
  logic [255:0] s_axis_llr_tdata;
  logic s_axis_llr_tlast;
  logic [4:0] s_axis_llr_tuser;
  logic m_axis_bits_tvalid;
  logic m_axis_bits_tready;
  logic [127:0] m_axis_bits_tdata;
  logic m_axis_bits_tlast;
  logic [23:0] m_axis_bits_tuser;
  logic irq;
  // Items and framing of the presented input beat, for the port checker
  logic [18:0] llr_side;

  // A netlist has its parameters built in
  lsd_ldpc_top
`ifndef LSD_NETLIST
  #(
      .NUM_CORES(NUM_CORES)
  )
`endif
  dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .s_axis_llr_tlast(s_axis_llr_tlast),
      .s_axis_llr_tuser(s_axis_llr_tuser),
      .m_axis_bits_tvalid(m_axis_bits_tvalid),
      .m_axis_bits_tready(m_axis_bits_tready),
      .m_axis_bits_tdata(m_axis_bits_tdata),
      .m_axis_bits_tlast(m_axis_bits_tlast),
      .m_axis_bits_tuser(m_axis_bits_tuser),
      .irq(irq)
  );

  lsd_ldpc_apb_master apb (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  lsd_ldpc_axis_source #(
      .DATA_W(256),
      .USER_W(5),
      .SEED_SALT(1),
      .SIDE_W(19)
  ) llr_source (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(s_axis_llr_tvalid),
      .tready(s_axis_llr_tready),
      .tdata(s_axis_llr_tdata),
      .tuser(s_axis_llr_tuser),
      .tlast(s_axis_llr_tlast),
      .tside(llr_side)
  );

  lsd_ldpc_axis_sink #(
      .DATA_W(128),
      .USER_W(24),
      .SEED_SALT(3)
  ) bits_sink (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(m_axis_bits_tvalid),
      .tready(m_axis_bits_tready),
      .tdata(m_axis_bits_tdata),
      .tuser(m_axis_bits_tuser),
      .tlast(m_axis_bits_tlast)
  );

  // Run settings
  string case_dir;
  string test_name = "";
  int unsigned seed = 1;
  bit random_ready = 0;
  bit show_cycles = 0;
  int ready_percent = 50;
  int gap_percent = 0;
  longint timeout = 400000;
  int settings[string];

  // Case contents of the running segment
  segment_t segment;
  item_t items[$];
  logic [127:0] expected_data[$];
  logic [23:0] expected_user[$];
  logic expected_last[$];
  logic [11:0] job_address[$];
  logic [31:0] job_data[$];

  // Results
  int failures = 0;
  int segment_number = 0;
  totals_t totals;
  longint largest_latency = 0;
  real largest_ratio = 0.0;
  longint codewords_checked = 0;
  longint latencies_checked = 0;

  // Reporting
  task automatic fail(input string message);
    failures++;
    if (failures <= 20)
      $display("FAIL test=%s seed=%0d segment=%0d %s", test_name, seed, segment_number, message);
    if (failures == 20) $display("tb_lsd_ldpc: further failures are counted but not printed");
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (longint'(cycle) > timeout) begin
      $display(
          "FAIL test=%s seed=%0d segment=%0d watchdog after %0d cycles: %0d of %0d input beats taken, %0d output beats received",
          test_name, seed, segment_number, cycle, llr_source.accepted(), llr_source.beats(),
          bits_sink.received());
      $fatal(1, "tb_lsd_ldpc: watchdog");
    end
  end

  // Case files
  task automatic read_settings(input string path);
    int fd;
    string name;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s", path);
    while ($fscanf(fd, "%s %d\n", name, value) == 2) settings[name] = value;
    $fclose(fd);
    if (!settings.exists("segments")) $fatal(1, "tb_lsd_ldpc: %s gives no segments", path);
  endtask

  function automatic int setting(input string name, input int default_value);
    return settings.exists(name) ? settings[name] : default_value;
  endfunction

  task automatic read_segment(input string folder);
    int fd;
    int fields;
    int value  [19];
    fd = $fopen({folder, "/segment.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s/segment.txt", folder);
    fields = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8],
        value[9],
        value[10],
        value[11],
        value[12],
        value[13],
        value[14],
        value[15],
        value[16],
        value[17],
        value[18]
    );
    $fclose(fd);
    if (fields != 19 || value[1] < AtResetNone || value[1] > AtResetHeld)
      $fatal(1, "tb_lsd_ldpc: %s/segment.txt cannot be parsed", folder);
    segment.program_table = value[0] != 0;
    segment.at_reset = value[1];
    segment.end_kind = value[2];
    segment.trigger = value[3];
    segment.trigger_value = value[4];
    segment.wait_cycles = value[5];
    segment.expect_full = value[6] != 0;
    segment.hold = value[7];
    segment.input_beats = value[8];
    segment.output_beats = value[9];
    segment.items = value[10];
    segment.codewords = value[11];
    segment.criterion_fail = value[12];
    segment.framing = value[13];
    segment.config_errors = value[14];
    segment.irq_status = value[15];
    segment.beat_taken = value[16];
    segment.access_done = value[17];
    segment.access_error = value[18] != 0;
  endtask

  task automatic read_jobs(input string path);
    int fd;
    logic [11:0] address;
    logic [31:0] data;
    job_address.delete();
    job_data.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s", path);
    while ($fscanf(
        fd, "%h %h\n", address, data
    ) == 2) begin
      job_address.push_back(address);
      job_data.push_back(data);
    end
    $fclose(fd);
  endtask

  // atohex stops at 32 bits, so a 128-bit word is read 8 digits at a time
  function automatic logic [127:0] hex_128(input string text);
    logic [127:0] value = '0;
    for (int i = 0; i < text.len(); i += 8) begin
      logic [31:0] word = 32'(text.substr(i, i + 7).atohex());
      value = (value << 32) | {96'd0, word};
    end
    return value;
  endfunction

  task automatic read_expected(input string path);
    int fd;
    string data_text;
    string user_text;
    int last;
    expected_data.delete();
    expected_user.delete();
    expected_last.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s", path);
    while ($fscanf(
        fd, "%s %s %d\n", data_text, user_text, last
    ) == 3) begin
      if (data_text.len() != 32 || user_text.len() != 6)
        $fatal(1, "tb_lsd_ldpc: %s line %0d cannot be parsed", path, expected_data.size() + 1);
      expected_data.push_back(hex_128(data_text));
      expected_user.push_back(24'(user_text.atohex()));
      expected_last.push_back(last != 0);
    end
    $fclose(fd);
  endtask

  // Items, with the side information of the input beats that complete them
  task automatic read_items(input string path, input int beat_base);
    int fd;
    int value[9];
    items.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s", path);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d\n",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8]
    ) == 9) begin
      item_t item;
      int beat;
      int count;
      item.marker = value[0] != 0;
      item.job = value[1];
      item.first_beat = value[2];
      item.beats = value[3];
      item.last_input_beat = value[4];
      item.bound = value[4+NUM_CORES];
      items.push_back(item);
      beat = beat_base + item.last_input_beat;
      if (beat >= llr_source.beats()) $fatal(1, "tb_lsd_ldpc: %s names beat %0d", path, beat);
      count = int'(llr_source.beat_side[beat][1:0]);
      if (count == 3) $fatal(1, "tb_lsd_ldpc: beat %0d completes more than three items", beat);
      llr_source.beat_side[beat][1:0] = 2'(count + 1);
      llr_source.beat_side[beat][2+5*count+:5] = {item.marker, 4'(item.job)};
    end
    $fclose(fd);
  endtask

  // Beats of jobs whose beats are taken one at a time, and whether the job stays open after each
  task automatic read_short_beats(input string path, input int beat_base);
    int fd;
    int beat;
    int open_after;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsd_ldpc: cannot open %s", path);
    while ($fscanf(
        fd, "%d %d\n", beat, open_after
    ) == 2) begin
      if (beat_base + beat >= llr_source.beats())
        $fatal(1, "tb_lsd_ldpc: %s names beat %0d", path, beat);
      llr_source.beat_side[beat_base+beat][17] = 1'b1;
      llr_source.beat_side[beat_base+beat][18] = open_after != 0;
    end
    $fclose(fd);
  endtask

  // Register access with pslverr checked
  task automatic write_register(input logic [11:0] address, input logic [31:0] data);
    logic error;
    apb.write(address, data, error);
    if (error) fail($sformatf("pslverr on the write of 0x%08h to 0x%03h", data, address));
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb.read(address, data, error);
    if (error) fail($sformatf("pslverr on the read of 0x%03h", address));
  endtask

  task automatic expect_register(input string name, input logic [11:0] address,
                                 input logic [31:0] expected);
    logic [31:0] data;
    read_register(address, data);
    if (data !== expected) fail($sformatf("%s expected=0x%08h got=0x%08h", name, expected, data));
  endtask

  task automatic program_table();
    for (int i = 0; i < job_address.size(); i++) write_register(job_address[i], job_data[i]);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // rst_n falls and rises just after a clock edge, as the output of the SoC's reset register.
  // The callers go on in the same time step, so each task returns once the new value is there.
  task automatic enter_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    wait (!rst_n);
  endtask

  task automatic leave_reset(input int cycles);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    wait (rst_n);
    bits_sink.ready_in_reset = 0;
  endtask

  // Held release: rst_n falls at the edge that closes a cycle in which the input refuses beats
  // and an output beat is presented and not taken. In that cycle the idle source offers the next
  // segment's first beat and the write of IRQ_ENABLE is in its setup phase, and both are held
  // across the reset while the sink keeps its tready pattern. The master cannot start a setup
  // phase at once, so a write is started before each cycle that is tried, and one that is not
  // used completes as usual.
  int held_beat_base;
  longint held_out_base = -1;
  bit held_write_done;
  logic held_write_error;

  task automatic hold_across_reset(input int next);
    longint limit;
    held_beat_base = llr_source.beats();
    llr_source.load($sformatf("%s/segment%0d/input.txt", case_dir, next));
    while (llr_source.busy) @(posedge clk);
    limit = longint'(cycle) + 20000;
    forever begin
      held_write_done = 0;
      fork
        begin
          apb.write(RegIrqEnable, 32'hF, held_write_error);
          held_write_done = 1;
        end
      join_none
      @(posedge clk);
      #150ps;
      if (s_axis_llr_tready === 1'b0 && m_axis_bits_tvalid === 1'b1 && m_axis_bits_tready === 1'b0)
        break;
      wait (held_write_done);
      if (held_write_error) fail("pslverr on a write of IRQ_ENABLE before the reset");
      if (longint'(cycle) > limit) begin
        fail("no cycle with the input refusing and an output beat stalled before the reset");
        break;
      end
    end
    llr_source.offer(held_beat_base);
    bits_sink.ready_in_reset = 1;
    @(posedge clk);
    if (s_axis_llr_tready !== 1'b0 || m_axis_bits_tvalid !== 1'b1 || m_axis_bits_tready !== 1'b0)
      fail($sformatf("the cycle before the reset has llr_tready=%b bits_tvalid=%b bits_tready=%b",
                     s_axis_llr_tready, m_axis_bits_tvalid, m_axis_bits_tready));
    rst_n <= 1'b0;
    wait (!rst_n);
    held_out_base = longint'(bits_sink.received());
  endtask

  // Counters against the sink's record since the held reset
  task automatic check_sink_counts();
    int codewords = 0;
    int criterion_fail = 0;
    int config_errors = 0;
    wait_quiet(400);
    for (int beat = int'(held_out_base); beat < bits_sink.received(); beat++) begin
      logic [23:0] user = bits_sink.beat_user[beat];
      if (!bits_sink.beat_last[beat]) continue;
      if (user[11:4] == 0) begin
        if (user[20]) config_errors++;
      end else begin
        codewords++;
        if (!user[UserCriterion]) criterion_fail++;
      end
    end
    expect_register("COUNT_CODEWORDS against the sink", RegCountCodewords, 32'(codewords));
    expect_register("COUNT_CRITERION_FAIL against the sink", RegCountCriterionFail,
                    32'(criterion_fail));
    expect_register("COUNT_CONFIG against the sink", RegCountConfig, 32'(config_errors));
    $display("tb_lsd_ldpc: since the reset the sink took %0d codewords, %0d failing the criterion, and %0d configuration errors",
             codewords, criterion_fail, config_errors);
  endtask

  // Beat comparison: every field, with the flushed bit of a last beat left to the caller
  function automatic string beat_text(input logic [127:0] data, input logic [23:0] user,
                                      input logic last);
    return $sformatf("tdata=%032h tuser=%06h tlast=%0d", data, user, last);
  endfunction

  function automatic int item_of_beat(input int beat);
    foreach (items[i]) if (beat < items[i].first_beat + items[i].beats) return i;
    return items.size();
  endfunction

  // Compares received beats with the segment's expected beats. Returns the number of complete
  // items received and whether the last carried the flushed flag.
  task automatic compare_beats(input int out_base, input int count, input bit allow_flushed,
                               output int complete_items, output bit flushed_seen);
    int mismatches = 0;
    complete_items = 0;
    flushed_seen   = 0;
    for (int beat = 0; beat < count; beat++) begin
      logic [127:0] data;
      logic [23:0] user;
      logic last;
      logic [23:0] compared;
      data = bits_sink.beat_data[out_base+beat];
      user = bits_sink.beat_user[out_base+beat];
      last = bits_sink.beat_last[out_base+beat];
      if (beat >= expected_data.size()) begin
        fail($sformatf(
             "item=%0d beat=%0d expected=none got=%s",
             item_of_beat(
                 beat
             ),
             beat,
             beat_text(
                 data, user, last
             )
             ));
        break;
      end
      compared = user;
      if (flushed_seen) begin
        fail($sformatf(
             "item=%0d beat=%0d follows the flushed item: got=%s",
             item_of_beat(
                 beat
             ),
             beat,
             beat_text(
                 data, user, last
             )
             ));
        break;
      end
      if (allow_flushed && last && user[UserFlushed]) begin
        compared[UserFlushed] = 1'b0;
        flushed_seen = 1;
      end
      if (data !== expected_data[beat] || compared !== expected_user[beat]
          || last !== expected_last[beat]) begin
        mismatches++;
        if (mismatches <= 3)
          fail($sformatf(
               "item=%0d beat=%0d expected=%s got=%s",
               item_of_beat(
                   beat
               ),
               beat - items[item_of_beat(
                   beat
               )].first_beat,
               beat_text(
                   expected_data[beat], expected_user[beat], expected_last[beat]
               ),
               beat_text(
                   data, user, last
               )
               ));
      end
      if (last) complete_items++;
    end
  endtask

  // Latency of every codeword, from its last input beat to its last output beat
  task automatic check_latency(input int in_base, input int out_base);
    int limit = setting("latency_max", 0);
    foreach (items[i]) begin
      longint latency;
      if (items[i].marker) continue;
      latency = bits_sink.handshake_cycle[out_base+items[i].first_beat+items[i].beats-1]
          - llr_source.handshake_cycle[in_base+items[i].last_input_beat];
      latencies_checked++;
      if (latency > largest_latency) largest_latency = latency;
      if (real'(latency) / real'(items[i].bound) > largest_ratio)
        largest_ratio = real'(latency) / real'(items[i].bound);
      if (latency > longint'(items[i].bound))
        fail($sformatf("item=%0d latency expected<=%0d got=%0d", i, items[i].bound, latency));
      if (limit > 0 && latency > longint'(limit))
        fail($sformatf("item=%0d latency expected<=%0d (target) got=%0d", i, limit, latency));
    end
  endtask

  // Handshake cycles of the segment's input beats and of the last beat of each item
  task automatic print_cycles(input int in_base, input int out_base);
    for (int beat = 0; beat < segment.input_beats; beat++)
      $display("tb_lsd_ldpc: segment %0d input beat %0d offered in cycle %0d taken in cycle %0d",
               segment_number, beat, llr_source.present_cycle[in_base+beat],
               llr_source.handshake_cycle[in_base+beat]);
    foreach (items[i])
      $display("tb_lsd_ldpc: segment %0d item %0d (%s of job %0d, input beat %0d) left in cycle %0d",
               segment_number, i, items[i].marker ? "marker" : "codeword", items[i].job,
               items[i].last_input_beat,
               bits_sink.handshake_cycle[out_base+items[i].first_beat+items[i].beats-1]);
  endtask

  // Steady-state rate over the codewords from measure_from on, and the acceptance of paced beats
  task automatic check_throughput(input int in_base, input int out_base);
    int measure_from = setting("measure_from", 0);
    int cycles_max = setting("cycles_per_codeword_max", 0);
    int accept_from = setting("accept_from_beat", -1);
    int late = 0;
    int late_after = 0;
    longint longest_wait = 0;
    if (measure_from > 0) begin
      int first = measure_from - 1;
      int last = items.size() - 1;
      longint span;
      real rate;
      span = bits_sink.handshake_cycle[out_base+items[last].first_beat+items[last].beats-1]
          - bits_sink.handshake_cycle[out_base+items[first].first_beat+items[first].beats-1];
      rate = real'(span) / real'(last - first);
      $display("tb_lsd_ldpc: %0.2f cycles a codeword over codewords %0d to %0d (%0d cycles)", rate,
               first + 1, last, span);
      if (cycles_max > 0 && rate > real'(cycles_max))
        fail($sformatf("cycles a codeword expected<=%0d got=%0.2f", cycles_max, rate));
    end
    if (accept_from >= 0) begin
      for (int beat = 0; beat < segment.input_beats; beat++) begin
        longint waited;
        waited = llr_source.handshake_cycle[in_base+beat] - llr_source.present_cycle[in_base+beat];
        if (waited == 0) continue;
        late++;
        if (waited > longest_wait) longest_wait = waited;
        if (beat >= accept_from) begin
          late_after++;
          if (late_after <= 3)
            fail($sformatf(
                 "input beat=%0d offered in cycle %0d taken in cycle %0d",
                 beat,
                 llr_source.present_cycle[in_base+beat],
                 llr_source.handshake_cycle[in_base+beat]
                 ));
        end
      end
      $display(
          "tb_lsd_ldpc: %0d input beats waited (longest %0d cycles), %0d of them from beat %0d",
          late, longest_wait, late_after, accept_from);
    end
  endtask

  // Waits until the output has been quiet for a while
  task automatic wait_quiet(input int cycles);
    int quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (m_axis_bits_tvalid) quiet = 0;
      else quiet++;
    end
  endtask

  // Counts of the items received before a flush or reset
  task automatic add_received(input int out_base, input int complete_items, input bit counters);
    int beat = out_base;
    for (int i = 0; i < complete_items; i++) begin
      logic [23:0] user;
      beat += items[i].beats;
      user = bits_sink.beat_user[beat-1];
      if (user[UserEndOfJob]) totals.irq_status |= 1;
      if (items[i].marker) continue;
      if (counters) totals.codewords++;
      if (!user[UserCriterion]) begin
        if (counters) totals.criterion_fail++;
        totals.irq_status |= 2;
      end
    end
  endtask

  task automatic run_segment(input int number, input int next_at_reset);
    string folder;
    int in_base;
    int out_base;
    int beat_base;
    bit flushed_seen;
    int complete_items;
    longint flush_cycle;
    bit in_progress;
    bit strict;

    folder = $sformatf("%s/segment%0d", case_dir, number);
    read_segment(folder);
    read_jobs({folder, "/jobs.txt"});
    read_expected({folder, "/expected.txt"});
    if (segment.at_reset == AtResetHeld) begin
      beat_base = held_beat_base;
    end else begin
      beat_base = llr_source.beats();
      llr_source.load({folder, "/input.txt"});
    end
    if (llr_source.beats() - beat_base != segment.input_beats)
      $fatal(
          1,
          "tb_lsd_ldpc: %s holds %0d input beats, segment.txt says %0d",
          folder,
          llr_source.beats() - beat_base,
          segment.input_beats
      );
    read_items({folder, "/items.txt"}, beat_base);
    read_short_beats({folder, "/short_beats.txt"}, beat_base);
    if (expected_data.size() != segment.output_beats || items.size() != segment.items)
      $fatal(1, "tb_lsd_ldpc: %s does not add up", folder);

    // A segment that starts at reset offers its first beat and an APB write of IRQ_ENABLE in
    // reset, in cycle 0 or in cycle 1, with the job table at its reset values. Neither may be
    // taken before cycle 1, and the model gives the cycles in which both are taken.
    in_base  = llr_source.accepted();
    out_base = bits_sink.received();
    if (segment.at_reset != AtResetNone) begin
      logic error;
      logic [31:0] enable;
      if (rst_n) $fatal(1, "tb_lsd_ldpc: segment %0d starts at reset out of reset", number);
      if (segment.end_kind == EndFlushAt)
        $fatal(1, "tb_lsd_ldpc: segment %0d starts at reset and ends in a timed flush", number);
      case (segment.at_reset)
        AtResetCycle0: begin
          llr_source.reset_offer = llr_source.OfferCycle0;
          apb.reset_setup = apb.SetupCycle0;
        end
        AtResetInReset: begin
          llr_source.reset_offer = llr_source.OfferInReset;
          apb.reset_setup = apb.SetupInReset;
        end
        AtResetCycle1: begin
          llr_source.reset_offer = llr_source.OfferCycle1;
          apb.reset_setup = apb.SetupCycle1;
        end
        AtResetHeld: llr_source.reset_offer = llr_source.OfferInReset;
        default: $fatal(1, "tb_lsd_ldpc: segment %0d starts at reset in way %0d", number,
                        segment.at_reset);
      endcase
      fork
        if (segment.at_reset == AtResetHeld) begin
          wait (held_write_done);
          error = held_write_error;
        end else begin
          apb.write(RegIrqEnable, 32'hF, error);
        end
        llr_source.send_range(beat_base, segment.input_beats);
        leave_reset(segment.hold);
      join
      llr_source.reset_offer = llr_source.OfferCycle1;
      apb.reset_setup = apb.SetupCycle1;
      $display(
          "tb_lsd_ldpc: after reset, APB write done in cycle %0d with pslverr=%0d, first beat offered in cycle %0d and taken in cycle %0d",
          apb.access_cycle, error, llr_source.present_cycle[in_base],
          llr_source.handshake_cycle[in_base]);
      if (llr_source.handshake_cycle[in_base] != longint'(segment.beat_taken))
        fail($sformatf(
             "the first beat after reset was taken in cycle %0d, the model gives %0d",
             llr_source.handshake_cycle[in_base],
             segment.beat_taken
             ));
      if (apb.access_cycle != longint'(segment.access_done) || error !== segment.access_error)
        fail($sformatf(
             "the APB write after reset completed in cycle %0d with pslverr=%0d, the model gives cycle %0d with pslverr=%0d",
             apb.access_cycle,
             error,
             segment.access_done,
             segment.access_error
             ));

      // The write took effect exactly when it completed without pslverr
      read_register(RegIrqEnable, enable);
      if (enable !== (segment.access_error ? 32'h0 : 32'hF))
        fail($sformatf("IRQ_ENABLE after the write at reset reads 0x%08h", enable));
      if (segment.access_error) write_register(RegIrqEnable, 32'hF);
    end else begin
      if (!rst_n) begin
        leave_reset(segment.hold);
        write_register(RegIrqEnable, 32'hF);
      end
      if (segment.program_table) program_table();
      if (segment.end_kind != EndFlushAt)
        fork
          llr_source.send_range(beat_base, segment.input_beats);
        join_none
    end

    case (segment.end_kind)
      EndNone: begin
        while (bits_sink.received() < out_base + segment.output_beats || llr_source.busy)
        @(posedge clk);
        compare_beats(out_base, segment.output_beats, 0, complete_items, flushed_seen);
        codewords_checked += longint'(segment.codewords);
        totals.codewords += longint'(segment.codewords);
        totals.criterion_fail += longint'(segment.criterion_fail);
        totals.framing += longint'(segment.framing);
        totals.config_errors += longint'(segment.config_errors);
        totals.irq_status |= segment.irq_status;
        if (!random_ready) check_latency(in_base, out_base);
        check_throughput(in_base, out_base);
        if (show_cycles) print_cycles(in_base, out_base);
      end

      EndFlush: begin
        // Trigger, then the producer stops at its next beat boundary
        strict = segment.trigger == TriggerOutputBeats;
        if (strict) bits_sink.stop_after = out_base + segment.trigger_value;
        wait_for_trigger(in_base, out_base);
        if (strict) begin
          while (!(bits_sink.received() == out_base + segment.trigger_value && m_axis_bits_tvalid))
          @(posedge clk);
        end
        wait_cycles(segment.wait_cycles);
        if (segment.expect_full) begin
          int low = 0;
          while (low < 200) begin
            @(posedge clk);
            low = s_axis_llr_tready ? 0 : low + 1;
          end
          if (dut.u_tb_port_checker.held_codewords != Slots + 2)
            fail($sformatf(
                 "%0d codewords held before the flush, expected %0d",
                 dut.u_tb_port_checker.held_codewords,
                 Slots + 2
                 ));
          expect_register("STATUS before the flush", RegStatus, 32'h7);
        end
        llr_source.abort_request = 1;
        write_register(RegCtrl, 32'h1);
        flush_cycle = apb.access_cycle;
        in_progress = bits_sink.packet_beats > 0 || bits_sink.waiting;
        wait_cycles(segment.hold);
        bits_sink.stop_after = -1;
        while (llr_source.busy) @(posedge clk);
        wait_quiet(300);

        // A beat left presented at the flush is taken afterwards as a beat outside a job
        if (llr_source.accepted() > in_base
            && llr_source.handshake_cycle[llr_source.accepted()-1] > flush_cycle) begin
          int beat = beat_base + llr_source.accepted() - in_base - 1;
          if (llr_source.beat_user[beat][4])
            $fatal(1, "tb_lsd_ldpc: the beat taken after the flush starts a job");
          totals.framing++;
          totals.irq_status |= 4;
        end

        // Items before the flush as the model gives them, then at most the one being sent, to
        // its tlast and flushed when it was still being sent once the flush took effect
        compare_beats(out_base, bits_sink.received() - out_base, 1, complete_items, flushed_seen);
        if (bits_sink.received() > out_base && !bits_sink.beat_last[bits_sink.received()-1])
          fail("the output stopped inside an item after the flush");
        if (strict && !in_progress) fail("no item was presented when the flush was requested");
        check_flushed_items(out_base, flush_cycle, complete_items);
        // A stalled last beat may not change, so it goes out with flushed clear
        if (strict && in_progress && !flushed_seen && !expected_last[segment.trigger_value])
          fail($sformatf(
               "item=%0d was stalled at the flush but ends without flushed", complete_items - 1));
        add_received(out_base, complete_items, 1);
        codewords_checked += longint'(complete_items);
        if (flushed_seen)
          $display("tb_lsd_ldpc: flush in cycle %0d, %0d of %0d items left, the last flushed",
                   flush_cycle, complete_items, segment.items);
        else
          $display("tb_lsd_ldpc: flush in cycle %0d, %0d of %0d items left, none flushed",
                   flush_cycle, complete_items, segment.items);
        expect_register("STATUS after the flush", RegStatus, 32'h0);
      end

      EndFlushAt: begin
        flush_after_last_beat(beat_base, in_base, flush_cycle);
        wait_cycles(segment.hold);
        wait_quiet(300);
        compare_beats(out_base, bits_sink.received() - out_base, 1, complete_items, flushed_seen);
        if (bits_sink.received() > out_base && !bits_sink.beat_last[bits_sink.received()-1])
          fail("the output stopped inside an item after the flush");
        check_flushed_items(out_base, flush_cycle, complete_items);
        add_received(out_base, complete_items, 1);
        codewords_checked += longint'(complete_items);

        // Error counts by the rule of the flush, from the generator
        totals.framing += longint'(segment.framing);
        totals.config_errors += longint'(segment.config_errors);
        totals.irq_status |= segment.irq_status;
        $display(
            "tb_lsd_ldpc: flush %0d cycles after the last beat, in cycle %0d, %0d of %0d items left, %0d framing and %0d configuration errors expected",
            segment.trigger_value, flush_cycle, complete_items, segment.items, segment.framing,
            segment.config_errors);
        write_register(RegCtrl, 32'h0);
        expect_register("STATUS after the flush", RegStatus, 32'h0);
        check_and_clear_counts("after the flush");
      end

      EndReset: begin
        wait_for_trigger(in_base, out_base);
        wait_cycles(segment.wait_cycles);
        if (next_at_reset == AtResetHeld) hold_across_reset(number + 1);
        else enter_reset();
        totals = '{0, 0, 0, 0, 0};
        compare_beats(out_base, bits_sink.received() - out_base, 0, complete_items, flushed_seen);
        $display("tb_lsd_ldpc: reset in cycle %0d, %0d of %0d items left", cycle, complete_items,
                 segment.items);
        codewords_checked += longint'(complete_items);
        while (llr_source.busy) @(posedge clk or posedge rst_n);
        if (next_at_reset == AtResetNone) leave_reset(segment.hold);
      end

      default: $fatal(1, "tb_lsd_ldpc: segment %0d ends with kind %0d", number, segment.end_kind);
    endcase
  endtask

  // Items that left around a flush: none first presented after it takes effect, and one still
  // being sent then ends with flushed
  task automatic check_flushed_items(input int out_base, input longint flush_cycle,
                                     input int complete_items);
    for (int i = 0; i < complete_items && i < items.size(); i++) begin
      int first = out_base + items[i].first_beat;
      int last = first + items[i].beats - 1;
      bit flushed = bits_sink.beat_user[last][UserFlushed];
      if (bits_sink.present_cycle[first] > flush_cycle + 1)
        fail($sformatf(
             "item=%0d first presented in cycle %0d after the flush in cycle %0d",
             i,
             bits_sink.present_cycle[first],
             flush_cycle
             ));
      if (bits_sink.present_cycle[last] > flush_cycle + 1 && !flushed)
        fail($sformatf("item=%0d was still being sent after the flush but ends without flushed", i));
      if (flushed && bits_sink.handshake_cycle[last] <= flush_cycle)
        fail($sformatf("item=%0d ended before the flush but has flushed set", i));
    end
  endtask

  // FLUSH with its access phase trigger_value cycles after the handshake of the segment's last
  // beat. The beats are offered back to back from a known cycle, and nothing in the input rules
  // lets one of them wait, so the write is placed before that handshake is seen. Gaps and pace
  // are off for these beats.
  task automatic flush_after_last_beat(input int beat_base, input int in_base,
                                       output longint flush_cycle);
    longint first_cycle;
    int offset;
    int gaps;
    int pace;
    logic error;
    offset = segment.input_beats - 1 + segment.trigger_value;
    gaps = llr_source.gap_percent;
    pace = llr_source.pace;
    llr_source.gap_percent = 0;
    llr_source.pace = 0;
    @(posedge clk);
    #200ps;
    first_cycle = longint'(cycle) + 2;
    flush_cycle = first_cycle + longint'(offset);
    fork
      begin
        @(posedge clk);
        llr_source.send_range(beat_base, segment.input_beats);
      end
      apb.write_at(RegCtrl, 32'h1, flush_cycle, error);
    join
    llr_source.gap_percent = gaps;
    llr_source.pace = pace;
    if (error) fail("pslverr on the write of FLUSH");
    if (apb.access_cycle != flush_cycle)
      fail($sformatf("FLUSH access phase in cycle %0d, placed in cycle %0d", apb.access_cycle,
                     flush_cycle));
    for (int beat = 0; beat < segment.input_beats; beat++) begin
      if (llr_source.handshake_cycle[in_base+beat] != first_cycle + longint'(beat)) begin
        fail($sformatf(
             "input beat=%0d offered back to back from cycle %0d was taken in cycle %0d, expected %0d",
             beat,
             first_cycle,
             llr_source.handshake_cycle[in_base+beat],
             first_cycle + longint'(beat)
             ));
        break;
      end
    end
  endtask

  // Counters, IRQ_STATUS and irq against the totals, then all cleared
  task automatic check_and_clear_counts(input string when);
    expect_register({"COUNT_CODEWORDS ", when}, RegCountCodewords, 32'(totals.codewords));
    expect_register({"COUNT_CRITERION_FAIL ", when}, RegCountCriterionFail,
                    32'(totals.criterion_fail));
    expect_register({"COUNT_FRAMING ", when}, RegCountFraming, 32'(totals.framing));
    expect_register({"COUNT_CONFIG ", when}, RegCountConfig, 32'(totals.config_errors));
    expect_register({"IRQ_STATUS ", when}, RegIrqStatus, 32'(totals.irq_status));
    if (irq !== (totals.irq_status != 0))
      fail($sformatf("irq %s expected=%0d got=%0d", when, totals.irq_status != 0, irq));
    write_register(RegIrqStatus, 32'hF);
    write_register(RegCountCodewords, 32'h0);
    write_register(RegCountCriterionFail, 32'h0);
    write_register(RegCountFraming, 32'h0);
    write_register(RegCountConfig, 32'h0);
    totals = '{0, 0, 0, 0, 0};
  endtask

  task automatic wait_for_trigger(input int in_base, input int out_base);
    longint start = longint'(cycle);
    case (segment.trigger)
      TriggerOutputBeats:
      while (bits_sink.received() < out_base + segment.trigger_value) @(posedge clk);
      TriggerInputBeats:
      while (llr_source.accepted() < in_base + segment.trigger_value) @(posedge clk);
      TriggerCycles:
      while (longint'(cycle) < start + longint'(segment.trigger_value)) @(posedge clk);
      default: $fatal(1, "tb_lsd_ldpc: unknown trigger %0d", segment.trigger);
    endcase
  endtask

  // Counters, interrupt status and the idle state at the end
  task automatic final_checks();
    wait_quiet(400);
    if (bits_sink.received() != 0 && !bits_sink.beat_last[bits_sink.received()-1])
      fail("the output ends inside an item");
    expect_register("ID", RegId, IdValue);
    expect_register("CONFIG", RegConfig, 32'(NUM_CORES));
    expect_register("STATUS", RegStatus, 32'h0);
    expect_register("COUNT_CODEWORDS", RegCountCodewords, 32'(totals.codewords));
    expect_register("COUNT_CRITERION_FAIL", RegCountCriterionFail, 32'(totals.criterion_fail));
    expect_register("COUNT_FRAMING", RegCountFraming, 32'(totals.framing));
    expect_register("COUNT_CONFIG", RegCountConfig, 32'(totals.config_errors));
    expect_register("IRQ_STATUS", RegIrqStatus, 32'(totals.irq_status));
    if (irq !== (totals.irq_status != 0))
      fail($sformatf("irq expected=%0d got=%0d", totals.irq_status != 0, irq));

    // Clear the interrupt status and the counters
    write_register(RegIrqStatus, 32'hF);
    expect_register("IRQ_STATUS after clearing", RegIrqStatus, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");
    write_register(RegCountCodewords, 32'h0);
    expect_register("COUNT_CODEWORDS after clearing", RegCountCodewords, 32'h0);

    // Unmapped address
    begin
      logic error;
      logic [31:0] unused_data;
      apb.read(RegUnmapped, unused_data, error);
      if (!error) fail("no pslverr on a read of an unmapped address");
    end
  endtask

  initial begin
    automatic string mode = "high";
    automatic int segments = 0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_lsd_ldpc: +case=<folder> is missing");
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    show_cycles = $test$plusargs("show_cycles");
    if ($value$plusargs("tready=%s", mode)) begin
      if (mode == "random") random_ready = 1;
      else if (mode != "high")
        $fatal(1, "tb_lsd_ldpc: +tready=%s is neither high nor random", mode);
    end
    read_settings({case_dir, "/case.txt"});
    segments = settings["segments"];
    llr_source.set_gaps(gap_percent, seed);
    llr_source.pace = setting("pace", 0);
    bits_sink.set_ready(random_ready, ready_percent, seed);
    totals = '{0, 0, 0, 0, 0};

    // Reset, then every segment in turn. A first segment that starts at reset releases the reset
    // itself.
    #1ns;
    rst_n = 1'b0;
    read_segment({case_dir, "/segment0"});
    if (segment.at_reset == AtResetNone) begin
      leave_reset(4);
      write_register(RegIrqEnable, 32'hF);
    end else begin
      @(posedge clk);
    end
    for (int number = 0; number < segments; number++) begin
      automatic int next_at_reset = AtResetNone;
      segment_number = number;
      if (number + 1 < segments) begin
        automatic segment_t saved = segment;
        read_segment($sformatf("%s/segment%0d", case_dir, number + 1));
        next_at_reset = segment.at_reset;
        segment = saved;
      end
      run_segment(number, next_at_reset);
    end
    if (held_out_base >= 0) check_sink_counts();
    final_checks();

    dut.u_tb_port_checker.report();
    dut.u_tb_reset_checker.report();
    failures += bits_sink.protocol_errors + dut.u_tb_port_checker.errors
        + dut.u_tb_reset_checker.errors;
    $display(
        "tb_lsd_ldpc: %0d codewords checked, largest latency %0d cycles (%0.3f of its bound) over %0d codewords",
        codewords_checked, largest_latency, largest_ratio, latencies_checked);
    if (failures != 0)
      $fatal(1, "tb_lsd_ldpc: test %s FAILED with %0d failures", test_name, failures);
    $display("tb_lsd_ldpc: test %s PASSED", test_name);
    $finish;
  end

endmodule

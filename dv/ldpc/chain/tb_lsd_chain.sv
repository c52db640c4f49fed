// Chained testbench: detector top, stream deparser and decoder top, checked against both models
module tb_lsd_chain #(
    parameter int DETECTOR_CORES = 2,
    parameter int STORE_DEPTH = 64,
    parameter int DECODER_CORES = 2
);

  // Detector registers
  localparam logic [11:0] DetectorId = 12'h000;
  localparam logic [11:0] DetectorVecJobs = 12'h01C;
  localparam logic [11:0] DetectorVecCount = 12'h020;
  localparam logic [11:0] DetectorIrqEnable = 12'h028;
  localparam logic [11:0] DetectorErrShort = 12'h030;
  localparam logic [11:0] DetectorErrApb = 12'h040;
  localparam logic [31:0] DetectorIdValue = 32'h4C53_4431;

  // Decoder registers
  localparam logic [11:0] DecoderId = 12'h000;
  localparam logic [11:0] DecoderStatus = 12'h008;
  localparam logic [11:0] DecoderIrqStatus = 12'h00C;
  localparam logic [11:0] DecoderIrqEnable = 12'h010;
  localparam logic [11:0] DecoderCountCodewords = 12'h020;
  localparam logic [11:0] DecoderCountCriterionFail = 12'h024;
  localparam logic [11:0] DecoderCountFraming = 12'h028;
  localparam logic [11:0] DecoderCountConfig = 12'h02C;
  localparam logic [31:0] DecoderIdValue = 32'h4C44_5043;

  // Clock, reset and cycle count
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [63:0] cycle;

  // rst_n falls after start-up so that every asynchronous reset sees an edge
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

  // Detector ports
  logic [11:0] detector_paddr;
  logic detector_psel;
  logic detector_penable;
  logic detector_pwrite;
  logic [31:0] detector_pwdata;
  logic [3:0] detector_pstrb;
  logic [2:0] detector_pprot;
  logic [31:0] detector_prdata;
  logic detector_pready;
  logic detector_pslverr;
  logic s_axis_chan_tvalid;
  logic s_axis_chan_tready;
  logic [127:0] s_axis_chan_tdata;
  logic [13:0] s_axis_chan_tuser;
  logic s_axis_chan_tlast;
  logic s_axis_vec_tvalid;
  logic s_axis_vec_tready;
  logic [127:0] s_axis_vec_tdata;
  logic [9:0] s_axis_vec_tuser;
  logic s_axis_vec_tlast;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [255:0] m_axis_llr_tdata;
  logic [10:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic detector_irq;

  // Decoder ports
  logic [11:0] decoder_paddr;
  logic decoder_psel;
  logic decoder_penable;
  logic decoder_pwrite;
  logic [31:0] decoder_pwdata;
  logic [3:0] decoder_pstrb;
  logic [2:0] decoder_pprot;
  logic [31:0] decoder_prdata;
  logic decoder_pready;
  logic decoder_pslverr;
  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;
  logic [255:0] s_axis_llr_tdata;
  logic [4:0] s_axis_llr_tuser;
  logic s_axis_llr_tlast;
  logic m_axis_bits_tvalid;
  logic m_axis_bits_tready;
  logic [127:0] m_axis_bits_tdata;
  logic [23:0] m_axis_bits_tuser;
  logic m_axis_bits_tlast;
  logic decoder_irq;

  lsd_top #(
      .NUM_CORES  (DETECTOR_CORES),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(detector_paddr),
      .psel(detector_psel),
      .penable(detector_penable),
      .pwrite(detector_pwrite),
      .pwdata(detector_pwdata),
      .pstrb(detector_pstrb),
      .pprot(detector_pprot),
      .prdata(detector_prdata),
      .pready(detector_pready),
      .pslverr(detector_pslverr),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(s_axis_chan_tready),
      .s_axis_chan_tdata(s_axis_chan_tdata),
      .s_axis_chan_tuser(s_axis_chan_tuser),
      .s_axis_chan_tlast(s_axis_chan_tlast),
      .s_axis_vec_tvalid(s_axis_vec_tvalid),
      .s_axis_vec_tready(s_axis_vec_tready),
      .s_axis_vec_tdata(s_axis_vec_tdata),
      .s_axis_vec_tuser(s_axis_vec_tuser),
      .s_axis_vec_tlast(s_axis_vec_tlast),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_llr_tlast(m_axis_llr_tlast),
      .irq(detector_irq)
  );

  lsd_ldpc_top #(
      .NUM_CORES(DECODER_CORES)
  ) u_decoder (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(decoder_paddr),
      .psel(decoder_psel),
      .penable(decoder_penable),
      .pwrite(decoder_pwrite),
      .pwdata(decoder_pwdata),
      .pstrb(decoder_pstrb),
      .pprot(decoder_pprot),
      .prdata(decoder_prdata),
      .pready(decoder_pready),
      .pslverr(decoder_pslverr),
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
      .irq(decoder_irq)
  );

  // Bus-functional models
  lsd_apb_master detector_apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(detector_paddr),
      .psel(detector_psel),
      .penable(detector_penable),
      .pwrite(detector_pwrite),
      .pwdata(detector_pwdata),
      .pstrb(detector_pstrb),
      .pprot(detector_pprot),
      .prdata(detector_prdata),
      .pready(detector_pready),
      .pslverr(detector_pslverr)
  );

  lsd_apb_master decoder_apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(decoder_paddr),
      .psel(decoder_psel),
      .penable(decoder_penable),
      .pwrite(decoder_pwrite),
      .pwdata(decoder_pwdata),
      .pstrb(decoder_pstrb),
      .pprot(decoder_pprot),
      .prdata(decoder_prdata),
      .pready(decoder_pready),
      .pslverr(decoder_pslverr)
  );

  lsd_axis_source #(
      .DATA_W(128),
      .USER_W(14),
      .SEED_SALT(1)
  ) chan_source (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(s_axis_chan_tvalid),
      .tready(s_axis_chan_tready),
      .tdata(s_axis_chan_tdata),
      .tuser(s_axis_chan_tuser),
      .tlast(s_axis_chan_tlast)
  );

  lsd_axis_source #(
      .DATA_W(128),
      .USER_W(10),
      .SEED_SALT(2)
  ) vec_source (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(s_axis_vec_tvalid),
      .tready(s_axis_vec_tready),
      .tdata(s_axis_vec_tdata),
      .tuser(s_axis_vec_tuser),
      .tlast(s_axis_vec_tlast)
  );

  lsd_chain_deparser deparser (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .llr_tvalid(m_axis_llr_tvalid),
      .llr_tready(m_axis_llr_tready),
      .llr_tdata(m_axis_llr_tdata),
      .llr_tuser(m_axis_llr_tuser),
      .llr_tlast(m_axis_llr_tlast),
      .out_tvalid(s_axis_llr_tvalid),
      .out_tready(s_axis_llr_tready),
      .out_tdata(s_axis_llr_tdata),
      .out_tuser(s_axis_llr_tuser),
      .out_tlast(s_axis_llr_tlast)
  );

  lsd_axis_sink #(
      .DATA_W(128),
      .USER_W(24),
      .SEED_SALT(4)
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
  string test_name;
  int unsigned seed = 1;
  longint unsigned timeout = 400000;

  // Case contents
  logic [11:0] detector_address[$];
  logic [31:0] detector_data[$];
  logic [11:0] decoder_address[$];
  logic [31:0] decoder_data[$];
  logic [255:0] llr_data[$];
  logic [10:0] llr_user[$];
  logic llr_last[$];
  logic [255:0] input_data[$];
  logic [4:0] input_user[$];
  logic input_last[$];
  logic [127:0] bits_data[$];
  logic [23:0] bits_user[$];
  logic bits_last[$];
  logic [127:0] sent_data[$];
  int sent_valid[$];
  int summary[string];
  localparam string SummaryKeys[5] = '{"clean", "vectors", "detector_jobs", "codewords", "criterion_fail"};

  // Results
  int failures = 0;
  int llr_failures = 0;
  int input_failures = 0;
  int bits_failures = 0;
  int llr_checked = 0;
  int input_checked = 0;
  int bits_checked = 0;
  int codeword_number = 0;
  int codeword_beat = 0;
  int codeword_bit_errors = 0;
  int codewords_with_errors = 0;

  task automatic fail(input string message);
    failures++;
    if (failures <= 30) $display("FAIL test=%s seed=%0d %s", test_name, seed, message);
    if (failures == 30) $display("tb_lsd_chain: further failures are counted but not printed");
  endtask

  // Case files

  function automatic int open_file(input string name);
    int fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_lsd_chain: cannot open %s/%s", case_dir, name);
    return fd;
  endfunction

  task automatic read_writes(input string name, input bit marked, ref logic [11:0] address[$],
                             ref logic [31:0] data[$]);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      logic [11:0] a;
      logic [31:0] d;
      int fields;
      if (line.len() <= 1) continue;
      fields = marked ? $sscanf(line, "W %h %h", a, d) : $sscanf(line, "%h %h", a, d);
      if (fields != 2) $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      address.push_back(a);
      data.push_back(d);
    end
    $fclose(fd);
  endtask

  task automatic read_llr(input string name);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      logic [255:0] d;
      logic [10:0] u;
      int l;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h %d", d, u, l) != 3 || l > 1)
        $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      llr_data.push_back(d);
      llr_user.push_back(u);
      llr_last.push_back(l == 1);
    end
    $fclose(fd);
  endtask

  task automatic read_input(input string name);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      logic [255:0] d;
      logic [4:0] u;
      int l;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h %d", d, u, l) != 3 || l > 1)
        $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      input_data.push_back(d);
      input_user.push_back(u);
      input_last.push_back(l == 1);
    end
    $fclose(fd);
  endtask

  task automatic read_bits(input string name);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      logic [127:0] d;
      logic [23:0] u;
      int l;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h %d", d, u, l) != 3 || l > 1)
        $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      bits_data.push_back(d);
      bits_user.push_back(u);
      bits_last.push_back(l == 1);
    end
    $fclose(fd);
  endtask

  task automatic read_sent(input string name);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      logic [127:0] d;
      int v;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h", d, v) != 2 || v < 1 || v > 128)
        $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      sent_data.push_back(d);
      sent_valid.push_back(v);
    end
    $fclose(fd);
  endtask

  task automatic read_summary(input string name);
    int fd = open_file(name);
    string line;
    while ($fgets(line, fd) != 0) begin
      string key;
      int value;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%s %d", key, value) != 2)
        $fatal(1, "tb_lsd_chain: %s cannot be parsed: %s", name, line);
      summary[key] = value;
    end
    $fclose(fd);
    foreach (SummaryKeys[i])
      if (!summary.exists(SummaryKeys[i]))
        $fatal(1, "tb_lsd_chain: %s has no %s", name, SummaryKeys[i]);
  endtask

  // Register access

  task automatic expect_register(input bit decoder, input logic [11:0] address,
                                 input logic [31:0] value, input string what);
    logic [31:0] data;
    logic error;
    if (decoder) decoder_apb.read(address, data, error);
    else detector_apb.read(address, data, error);
    if (error !== 1'b0 || data !== value)
      fail($sformatf("%s: register 0x%03h expected 0x%08h got 0x%08h pslverr %b", what, address,
                     value, data, error));
  endtask

  task automatic write_register(input bit decoder, input logic [11:0] address,
                                input logic [31:0] data);
    logic error;
    if (decoder) decoder_apb.write(address, data, error);
    else detector_apb.write(address, data, error);
    if (error !== 1'b0)
      fail($sformatf("%s write 0x%03h=0x%08h gave pslverr", decoder ? "decoder" : "detector",
                     address, data));
  endtask

  task automatic reset_design();
    #1ns;
    rst_n = 1'b0;
    @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      if (s_axis_chan_tready !== 1'b0 || s_axis_vec_tready !== 1'b0 || m_axis_llr_tvalid !== 1'b0
          || detector_pready !== 1'b0 || detector_irq !== 1'b0 || s_axis_llr_tready !== 1'b0
          || m_axis_bits_tvalid !== 1'b0 || decoder_pready !== 1'b0 || decoder_irq !== 1'b0)
        fail("a ready, valid, pready or irq output is high in reset");
    end
    #100ps;
    rst_n = 1'b1;
  endtask

  task automatic configure();
    expect_register(0, DetectorId, DetectorIdValue, "detector ID");
    expect_register(1, DecoderId, DecoderIdValue, "decoder ID");
    foreach (detector_address[i]) write_register(0, detector_address[i], detector_data[i]);
    foreach (decoder_address[i]) write_register(1, decoder_address[i], decoder_data[i]);
    foreach (detector_address[i])
      expect_register(0, detector_address[i], detector_data[i], "detector entry read back");
    foreach (decoder_address[i])
      expect_register(1, decoder_address[i], decoder_data[i], "decoder entry read back");
    write_register(0, DetectorIrqEnable, 32'h0);
    write_register(1, DecoderIrqEnable, 32'h0);
  endtask

  // Checks, in stream order as beats arrive

  // Detector LLRs against the detector's model, lane by lane
  task automatic check_llr(input int index);
    logic [255:0] got = deparser.taken_data[index];
    if (index >= llr_data.size()) begin
      llr_failures++;
      fail($sformatf("detector vector %0d is beyond the %0d expected", index, llr_data.size()));
      return;
    end
    if (got !== llr_data[index] || deparser.taken_user[index] !== llr_user[index]
        || deparser.taken_last[index] !== llr_last[index]) begin
      string lanes = "";
      int shown = 0;
      llr_failures++;
      for (int lane = 0; lane < 32; lane++) begin
        logic signed [7:0] expected_llr = llr_data[index][8*lane+:8];
        logic signed [7:0] got_llr = got[8*lane+:8];
        if (got_llr !== expected_llr && shown < 4) begin
          lanes = {lanes, $sformatf(" lane %0d expected %0d got %0d", lane, expected_llr, got_llr)};
          shown++;
        end
      end
      fail($sformatf("detector vector %0d (cycle %0d): tuser expected %03h got %03h, tlast expected %0d got %0d,%s",
                     index, deparser.taken_cycle[index], llr_user[index], deparser.taken_user[index],
                     llr_last[index], deparser.taken_last[index], lanes));
    end
  endtask

  // Deparser output against the deparsing of the generator
  task automatic check_input(input int index);
    if (index >= input_data.size()) begin
      input_failures++;
      fail($sformatf("decoder input beat %0d is beyond the %0d expected", index, input_data.size()));
      return;
    end
    if (deparser.sent_data[index] !== input_data[index] || deparser.sent_user[index] !== input_user[index]
        || deparser.sent_last[index] !== input_last[index]) begin
      input_failures++;
      fail($sformatf("decoder input beat %0d: expected %064h %02h %0d got %064h %02h %0d", index,
                     input_data[index], input_user[index], input_last[index],
                     deparser.sent_data[index], deparser.sent_user[index],
                     deparser.sent_last[index]));
    end
  endtask

  // Decoded bits against the chained models and, in a clean case, against the transmitted bits
  task automatic check_bits(input int index);
    logic [127:0] got = bits_sink.beat_data[index];
    logic [23:0] user = bits_sink.beat_user[index];
    logic last = bits_sink.beat_last[index];
    if (index >= bits_data.size()) begin
      bits_failures++;
      fail($sformatf("output beat %0d is beyond the %0d expected", index, bits_data.size()));
      return;
    end
    if (got !== bits_data[index] || user !== bits_user[index] || last !== bits_last[index]) begin
      bits_failures++;
      fail($sformatf("codeword %0d (job %0d) beat %0d: expected %032h tuser %06h tlast %0d, got %032h tuser %06h tlast %0d",
                     codeword_number, bits_user[index][3:0], codeword_beat, bits_data[index],
                     bits_user[index], bits_last[index], got, user, last));
    end

    // A beat of the wrong size counts as wholly wrong
    if (summary["clean"] != 0 && index < sent_data.size()) begin
      logic [127:0] mask = sent_valid[index] == 128 ? '1 : (128'd1 << sent_valid[index]) - 128'd1;
      logic [127:0] errors = (got ^ sent_data[index]) & mask;
      if (int'(user[11:4]) != sent_valid[index] || ((got & ~mask) != 0))
        codeword_bit_errors += 128;
      codeword_bit_errors += $countones(errors);
    end

    codeword_beat++;
    if (bits_last[index]) begin
      if (codeword_bit_errors != 0) begin
        codewords_with_errors++;
        fail($sformatf("codeword %0d (job %0d): %0d decoded bits differ from the transmitted bits",
                       codeword_number, bits_user[index][3:0], codeword_bit_errors));
      end
      codeword_number++;
      codeword_beat = 0;
      codeword_bit_errors = 0;
    end
  endtask

  task automatic check_arrivals();
    while (llr_checked < deparser.taken_data.size()) begin
      check_llr(llr_checked);
      llr_checked++;
    end
    while (input_checked < deparser.sent_data.size()) begin
      check_input(input_checked);
      input_checked++;
    end
    while (bits_checked < bits_sink.received()) begin
      check_bits(bits_checked);
      bits_checked++;
    end
  endtask

  function automatic string progress();
    return $sformatf(
        "detector vectors %0d of %0d, decoder input beats %0d of %0d, output beats %0d of %0d",
        deparser.taken_data.size(), llr_data.size(), deparser.sent_data.size(), input_data.size(),
        bits_sink.received(), bits_data.size());
  endfunction

  // Watchdog and masked interrupts
  always @(posedge clk) begin
    if (rst_n && (detector_irq === 1'b1 || decoder_irq === 1'b1))
      fail($sformatf("irq high with every interrupt masked in cycle %0d", cycle));
    if (rst_n && cycle >= timeout + 64'd5000)
      $fatal(1, "FAIL test=%s seed=%0d timeout after %0d cycles, %s", test_name, seed, timeout,
             progress());
  end

  int bits_valid_cycles;
  initial begin
    bits_valid_cycles = 0;
    forever begin
      @(posedge clk);
      if (rst_n && m_axis_bits_tvalid === 1'b1) bits_valid_cycles++;
    end
  end

  // Where a stalled run stands, from the ports and the decoder's status registers
  task automatic report_timeout();
    logic [31:0] value[5];
    logic error[5];
    decoder_apb.read(DecoderStatus, value[0], error[0]);
    decoder_apb.read(DecoderIrqStatus, value[1], error[1]);
    decoder_apb.read(DecoderCountCodewords, value[2], error[2]);
    decoder_apb.read(DecoderCountFraming, value[3], error[3]);
    decoder_apb.read(DecoderCountConfig, value[4], error[4]);
    foreach (error[i]) if (error[i] !== 1'b0) fail("decoder status read gave pslverr");
    fail($sformatf("timeout after %0d cycles, %s", timeout, progress()));
    fail($sformatf(
         "decoder STATUS 0x%08h IRQ_STATUS 0x%08h COUNT_CODEWORDS %0d COUNT_FRAMING %0d COUNT_CONFIG %0d, m_axis_bits_tvalid high in %0d cycles",
         value[0], value[1], value[2], value[3], value[4], bits_valid_cycles));
  endtask

  task automatic check_final();
    if (chan_source.aborted || vec_source.aborted) fail("a detector input stopped early");
    if (deparser.taken_data.size() != llr_data.size())
      fail($sformatf("expected %0d detector vectors got %0d", llr_data.size(),
                     deparser.taken_data.size()));
    if (deparser.sent_data.size() != input_data.size())
      fail($sformatf("expected %0d decoder input beats got %0d", input_data.size(),
                     deparser.sent_data.size()));
    if (bits_sink.received() != bits_data.size())
      fail($sformatf("expected %0d output beats got %0d", bits_data.size(), bits_sink.received()));
    if (deparser.framing_errors != 0)
      fail($sformatf("%0d framing errors in the detector's stream", deparser.framing_errors));
    if (summary["clean"] != 0 && codeword_number != summary["codewords"])
      fail($sformatf("%0d of %0d codewords compared with the transmitted bits", codeword_number,
                     summary["codewords"]));

    expect_register(0, DetectorVecCount, 32'(summary["vectors"]), "detector VEC_COUNT");
    expect_register(0, DetectorVecJobs, 32'(summary["detector_jobs"]), "detector VEC_JOBS");
    for (logic [11:0] address = DetectorErrShort; address <= DetectorErrApb; address += 12'h4)
      expect_register(0, address, 32'h0, "detector error counter");
    expect_register(1, DecoderCountCodewords, 32'(summary["codewords"]), "decoder COUNT_CODEWORDS");
    expect_register(1, DecoderCountCriterionFail, 32'(summary["criterion_fail"]),
                    "decoder COUNT_CRITERION_FAIL");
    expect_register(1, DecoderCountFraming, 32'h0, "decoder COUNT_FRAMING");
    expect_register(1, DecoderCountConfig, 32'h0, "decoder COUNT_CONFIG");
  endtask

  initial begin : main
    automatic string llr_ready = "high";
    automatic string bits_ready = "high";
    automatic int gap_percent = 0;
    automatic string transmitted;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_lsd_chain: +case=<dir> is required");
    test_name = case_dir;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("llr_ready=%s", llr_ready));
    void'($value$plusargs("tready=%s", bits_ready));
    void'($value$plusargs("gaps=%d", gap_percent));
    if (llr_ready != "high" && llr_ready != "random")
      $fatal(1, "tb_lsd_chain: +llr_ready must be high or random");
    if (bits_ready != "high" && bits_ready != "random")
      $fatal(1, "tb_lsd_chain: +tready must be high or random");
    if (gap_percent < 0 || gap_percent > 90) $fatal(1, "tb_lsd_chain: +gaps must be 0 to 90");

    read_writes("apb.txt", 1, detector_address, detector_data);
    read_writes("jobs.txt", 0, decoder_address, decoder_data);
    chan_source.load({case_dir, "/chan.txt"});
    vec_source.load({case_dir, "/vec.txt"});
    deparser.load({case_dir, "/deparse.txt"});
    read_llr("llr.txt");
    read_input("input.txt");
    read_bits("expected.txt");
    read_sent("sent.txt");
    read_summary("summary.txt");
    if (llr_data.size() != summary["vectors"] || vec_source.beats() != summary["vectors"])
      $fatal(1, "tb_lsd_chain: the case's vector counts disagree");
    if (summary["clean"] != 0 && sent_data.size() != bits_data.size())
      $fatal(1, "tb_lsd_chain: a clean case needs the transmitted bits of every output beat");
    $display("tb_lsd_chain: %s, %0d channel rows, %0d vectors, %0d decoder input beats, %0d codewords",
             test_name, chan_source.beats(), vec_source.beats(), input_data.size(),
             summary["codewords"]);

    vec_source.set_gaps(gap_percent, seed);
    deparser.set_flow(llr_ready == "random", 50, gap_percent, seed + 1);
    bits_sink.set_ready(bits_ready == "random", 50, seed + 2);

    reset_design();
    configure();

    fork
      chan_source.send();
      vec_source.send();
      begin
        while (bits_sink.received() < bits_data.size() && cycle < timeout) begin
          @(posedge clk);
          check_arrivals();
        end
        if (cycle >= timeout) report_timeout();
      end
    join

    // Anything late or extra shows up here
    repeat (2000) @(posedge clk);
    check_arrivals();
    check_final();
    transmitted = $sformatf("%0d", codewords_with_errors);

    // Backpressure that was asked for must have happened
    if (llr_ready == "random" && deparser.stall_cycles == 0)
      fail("the detector's LLR output never waited on tready");
    if (bits_ready == "random" && bits_sink.stall_cycle.size() == 0)
      fail("the decoder's output never waited on tready");

    $display("tb_lsd_chain: %s test=%s seed=%0d llr_ready=%s tready=%s gaps=%0d%%",
             failures == 0 ? "PASS" : "FAIL", test_name, seed, llr_ready, bits_ready, gap_percent);
    $display("tb_lsd_chain: %s, cycles %0d", progress(), cycle);
    if (summary["clean"] == 0) transmitted = "not compared, the case is not clean";
    $display("tb_lsd_chain: mismatches: detector LLRs %0d, decoder input %0d, decoded beats %0d, codewords against transmitted bits %s",
             llr_failures, input_failures, bits_failures, transmitted);
    if (failures != 0) $fatal(1, "tb_lsd_chain: %0d failures", failures);
    $finish;
  end

endmodule

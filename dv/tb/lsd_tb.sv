// Top-level testbench: replays a generated case through lsd_top and checks the LLR stream

`ifndef LSD_NUM_CORES
`define LSD_NUM_CORES 8
`endif
`ifndef LSD_STORE_DEPTH
`define LSD_STORE_DEPTH 1024
`endif

module lsd_tb;

  localparam int NumCores = `LSD_NUM_CORES;
  localparam int StoreDepth = `LSD_STORE_DEPTH;
  localparam int TableEntries = 16;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParams = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegBank0Job = 12'h010;
  localparam logic [11:0] RegBank1Job = 12'h014;
  localparam logic [11:0] RegChanJobs = 12'h018;
  localparam logic [11:0] RegVecJobs = 12'h01C;
  localparam logic [11:0] RegVecCount = 12'h020;
  localparam logic [11:0] RegIrqStatus = 12'h024;
  localparam logic [11:0] RegIrqEnable = 12'h028;
  localparam logic [11:0] RegErrShort = 12'h030;
  localparam logic [11:0] RegErrIndex = 12'h034;
  localparam logic [11:0] RegErrDup = 12'h038;
  localparam logic [11:0] RegErrUnloaded = 12'h03C;
  localparam logic [11:0] RegErrApb = 12'h040;
  localparam logic [11:0] RegCfgBase = 12'h100;

  localparam logic [31:0] IdValue = 32'h4C53_4431;
  localparam logic [31:0] CfgReset = 32'h7F00_4011;
  localparam logic [31:0] CfgMask = 32'h7F0F_F377;
  // Fields that the figures depend on (NT, MOD and K)
  localparam logic [31:0] FiguresMask = 32'h0000_F307;
  // No beat or APB access is taken in cycle 0 after reset (interface document, Reset and flush)
  localparam int FirstAcceptCycle = 1;

  typedef struct {
    logic [31:0] word;
    int cfg_index;
    int nt;
    int nr;
    int modulation;
    int k;
    int s1;
    int p;
    int ii;
    int l;
    int epoch;
    int number;
    bit sync;
    int sync_parity;
  } job_t;

  // An epoch runs from reset or flush to the next reset or flush
  typedef struct {
    string finish;
    // How traffic meets the reset release that starts the epoch: none, cycle0, in_reset or held
    string release_kind;
    int take;
    int first_job;
    int jobs;
    int first_chan;
    int chan_beats;
    int first_vector;
    int vectors;
    int first_write;
    int writes;
    int chan_base;
    int vec_base;
    int llr_base;
    bit parity_known;
    longint flush_cycle;
    longint drain_cycle;
    int stall_base;
    int ready_segment;
    longint start_cycle;
    longint reset_cycle;
    int chan_jobs_done;
    int taken;
  } epoch_t;

  // Clock, reset and cycle count
  logic clk;
  // rst_n clears the design's registers asynchronously, but after the power-on fall the testbench
  // changes it only with a nonblocking assignment at a rising clock edge, as the SoC's reset
  // register would
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [63:0] cycle;

  // rst_n starts high and reset_design lowers it before the clock starts, so that every
  // asynchronous reset sees a falling edge whatever value the simulator gave rst_n at start-up
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
  end

  // The clock starts after the reset has fallen, so no clock edge races the reset edge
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
  logic irq;

  // A netlist has its parameters built in
  lsd_top
`ifndef LSD_NETLIST
  #(
      .NUM_CORES  (NumCores),
      .STORE_DEPTH(StoreDepth)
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
      .irq(irq)
  );

  lsd_apb_master apb (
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
      .pslverr(pslverr)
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

  lsd_axis_sink #(
      .DATA_W(256),
      .USER_W(11),
      .SEED_SALT(3)
  ) llr_sink (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata(m_axis_llr_tdata),
      .tuser(m_axis_llr_tuser),
      .tlast(m_axis_llr_tlast)
  );

  // Run settings
  string case_dir;
  string case_name;
  int unsigned seed = 1;
  bit random_ready = 0;
  int gap_percent = 0;
  // Flush epochs set and clear FLUSH back to back, "frozen" or "window" (see flush_epoch)
  string flush_pulse = "";
  longint unsigned timeout = 200000;

  // Case contents
  logic [11:0] apb_address[$];
  logic [31:0] apb_data[$];
  logic [255:0] expected_data[$];
  logic [10:0] expected_user[$];
  logic expected_last[$];
  int expected_latency[$];
  int expected_segment[$];
  int expected_offset[2][$];
  string meta[string];
  epoch_t epochs[$];
  int model_latency[logic [31:0]];
  // Entry that the APB write at a reset release writes, and its value, from meta.json
  int release_entry;
  int release_word;
  string trace_path = "";

  // Expectations derived from the stimulus
  logic [31:0] cfg_table[TableEntries];
  job_t jobs[$];
  int vector_job[$];
  bit loaded[longint];
  int expected_short = 0;
  int expected_index = 0;
  int expected_dup = 0;
  int expected_unloaded = 0;
  int refused_writes = 0;
  int counted_from = 0;
  bit epoch_over = 0;
  int llr_checked = 0;
  string test_name = "";

  // Results
  int failures = 0;
  int beats_checked = 0;
  int content_failures = 0;
  int latency_failures = 0;
  int latency_min[int];
  int latency_max[int];
  int latency_count[int];
  logic [31:0] latency_word[int];
  int required_rate = 0;
  real measured_rate = 0.0;
  int vectors_accepted = 0;
  int exact_accepts = 0;
  bit irq_must_be_low = 0;

  // Reporting
  task automatic fail(input string message);
    failures++;
    if (failures <= 20)
      $display("FAIL test=%s case=%s seed=%0d %s", test_name, case_name, seed, message);
    if (failures == 20) $display("lsd_tb: further failures are counted but not printed");
  endtask

  function automatic string beat_text(input logic [255:0] data, input logic [10:0] user,
                                      input logic last);
    return $sformatf("tdata=%064h tuser=%03h tlast=%0d", data, user, last);
  endfunction

  // Text helpers
  function automatic bit is_hex(input string text);
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 0;
    end
    return 1;
  endfunction

  function automatic bit is_decimal(input string text);
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (!(c >= "0" && c <= "9")) return 0;
    end
    return 1;
  endfunction

  function automatic bit read_line(input int fd, output string line);
    return $fgets(line, fd) != 0;
  endfunction

  function automatic void split(input string line, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == " " || c == "\t" || c == "\n" || c == 8'h0D) begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  // P and II from the formulas of the interface document, computed here as an independent
  // reference. L is taken from the model's table in meta.json, so that the model holds the only
  // copy of the latency formula.
  function automatic job_t figures(input int cfg_index, input logic [31:0] word);
    job_t job;
    int   points;
    int   children;
    int   size;
    int   early;
    job.word = word;
    job.cfg_index = cfg_index;
    job.nt = int'(word[2:0]);
    job.nr = int'(word[6:4]);
    job.modulation = int'(word[9:8]);
    job.k = int'(word[15:12]);
    points = 2 << job.modulation;
    children = (job.modulation == 0) ? 2 : 4;
    size = (job.k < points) ? job.k : points;
    job.s1 = size;
    job.p = size;
    for (int level = 2; level < 2 * job.nt; level++) begin
      size  = (job.k < size * children) ? job.k : size * children;
      early = int'(size >= 1 + 2 * children);
      early += int'(size >= early + 1 + children);
      job.p += 2 + size - early;
    end
    job.ii = (job.p + NumCores - 1) / NumCores;
    if (job.nt > job.ii) job.ii = job.nt;
    if ((2 * job.p + 13 + 4 * NumCores - 1) / (4 * NumCores) > job.ii)
      job.ii = (2 * job.p + 13 + 4 * NumCores - 1) / (4 * NumCores);
    if (!model_latency.exists(word & FiguresMask))
      $fatal(1, "lsd_tb: meta.json gives no figures for configuration 0x%08h", word);
    job.l = model_latency[word&FiguresMask];
    return job;
  endfunction

  function automatic longint loaded_key(input int job, input int subcarrier);
    return longint'(job) * longint'(StoreDepth) + longint'(subcarrier);
  endfunction

  // Only the fields that decide legality are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit cfg_legal(input logic [31:0] word);
    logic [2:0] nt = word[2:0];
    logic [2:0] nr = word[6:4];
    logic [3:0] k = word[15:12];
    return nt >= 1 && nt <= 4 && nr >= nt && nr <= 4 && k >= 4 && k <= 12;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Case files
  task automatic read_apb(input string path);
    int fd;
    int line_number = 0;
    string line;
    string tokens[$];
    logic [31:0] address;
    logic [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "lsd_tb: cannot open %s", path);
    forever begin
      bit well_formed;
      if (!read_line(fd, line)) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      well_formed = tokens.size() == 3 && tokens[0] == "W";
      well_formed &= tokens[1].len() == 3 && is_hex(tokens[1]);
      well_formed &= tokens[2].len() == 8 && is_hex(tokens[2]);
      if (!well_formed)
        $fatal(1, "lsd_tb: %s line %0d cannot be parsed: %s", path, line_number, line);
      void'($sscanf(tokens[1], "%h", address));
      void'($sscanf(tokens[2], "%h", data));
      if (address < 32'(RegCfgBase) || address > 32'h1F0 || address[3:0] != 4'h0)
        $fatal(
            1,
            "lsd_tb: %s line %0d writes 0x%03h, only configuration entries are supported",
            path,
            line_number,
            address
        );
      apb_address.push_back(address[11:0]);
      apb_data.push_back(data);
    end
    $fclose(fd);
  endtask

  task automatic read_expected(input string path);
    int fd;
    int line_number = 0;
    string line;
    string tokens[$];
    logic [255:0] data;
    logic [15:0] user;
    int latency;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "lsd_tb: cannot open %s", path);
    forever begin
      bit well_formed;
      if (!read_line(fd, line)) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      well_formed = tokens.size() == 4;
      well_formed &= tokens[0].len() == 64 && is_hex(tokens[0]);
      well_formed &= tokens[1].len() == 3 && is_hex(tokens[1]);
      well_formed &= (tokens[2] == "0" || tokens[2] == "1") && is_decimal(tokens[3]);
      if (!well_formed)
        $fatal(1, "lsd_tb: %s line %0d cannot be parsed: %s", path, line_number, line);
      void'($sscanf(tokens[0], "%h", data));
      void'($sscanf(tokens[1], "%h", user));
      void'($sscanf(tokens[3], "%d", latency));
      if (user[15:11] != 0) $fatal(1, "lsd_tb: %s line %0d tuser too wide", path, line_number);
      expected_data.push_back(data);
      expected_user.push_back(user[10:0]);
      expected_last.push_back(tokens[2] == "1");
      expected_latency.push_back(latency);
    end
    $fclose(fd);
  endtask

  // Flat JSON reader: every scalar is stored under its dotted path, such as "jobs.0.cfg_index"
  task automatic read_meta(input string path);
    int fd;
    int c;
    int pending = -1;
    int depth = 0;
    string name[32];
    bit in_array[32];
    int index[32];
    string key[32];
    bit has_key[32];
    string text;
    string child;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "lsd_tb: cannot open %s", path);
    forever begin
      if (pending >= 0) c = pending;
      else c = $fgetc(fd);
      pending = -1;
      if (c < 0) break;

      // Name a value would take in the open container
      if (depth > 0) begin
        string part = in_array[depth] ? $sformatf("%0d", index[depth]) : key[depth];
        child = (name[depth] == "") ? part : {name[depth], ".", part};
      end else begin
        child = "";
      end

      if (c == " " || c == "\n" || c == 13 || c == "\t" || c == ":") begin
        continue;
      end else if (c == "{" || c == "[") begin
        if (depth == 31) $fatal(1, "lsd_tb: %s nests too deep", path);
        depth++;
        name[depth] = child;
        in_array[depth] = (c == "[");
        index[depth] = 0;
        has_key[depth] = 0;
      end else if (c == "}" || c == "]") begin
        if (depth == 0) $fatal(1, "lsd_tb: %s has an unmatched bracket", path);
        depth--;
      end else if (c == ",") begin
        if (depth == 0) $fatal(1, "lsd_tb: %s has a stray comma", path);
        if (in_array[depth]) index[depth]++;
        else has_key[depth] = 0;
      end else if (c == "\"") begin
        text = "";
        forever begin
          c = $fgetc(fd);
          if (c < 0) $fatal(1, "lsd_tb: %s ends inside a string", path);
          if (c == "\"") break;
          if (c == "\\") c = $fgetc(fd);
          text = {text, string'(byte'(c))};
        end
        if (depth > 0 && !in_array[depth] && !has_key[depth]) begin
          key[depth] = text;
          has_key[depth] = 1;
        end else begin
          meta[child] = text;
        end
      end else begin
        text = "";
        while (!(c < 0 || c == "," || c == "}" || c == "]" || c == " " || c == "\n" || c == 13
                 || c == "\t")) begin
          text = {text, string'(byte'(c))};
          c = $fgetc(fd);
        end
        pending = c;
        meta[child] = text;
      end
    end
    if (depth != 0) $fatal(1, "lsd_tb: %s ends inside a container", path);
    $fclose(fd);
  endtask

  task automatic meta_int(input string path, output int value);
    if (!meta.exists(path)) $fatal(1, "lsd_tb: meta.json has no %s", path);
    if ($sscanf(meta[path], "%d", value) != 1)
      $fatal(1, "lsd_tb: meta.json %s is not a number: %s", path, meta[path]);
  endtask

  // The model's figures of every configuration in use, P and II checked against the formulas
  task automatic read_figures();
    int count = 0;
    while (meta.exists($sformatf("figures.%0d.word", count))) begin
      int word;
      int value;
      meta_int($sformatf("figures.%0d.word", count), word);
      meta_int($sformatf("figures.%0d.l", count), value);
      model_latency[32'(word)&FiguresMask] = value;
      count++;
    end
    if (!model_latency.exists(CfgReset & FiguresMask))
      $fatal(1, "lsd_tb: meta.json gives no figures for the reset entry");
    meta_int("release_entry", release_entry);
    meta_int("release_word", release_word);
    if (release_entry < 0 || release_entry >= TableEntries || !cfg_legal(32'(release_word)))
      $fatal(1, "lsd_tb: meta.json gives no legal release entry");
    for (int i = 0; i < count; i++) begin
      int   word;
      int   value;
      job_t cfg;
      meta_int($sformatf("figures.%0d.word", i), word);
      cfg = figures(0, 32'(word));
      meta_int($sformatf("figures.%0d.p", i), value);
      if (value != cfg.p)
        $fatal(1, "lsd_tb: meta.json P of 0x%08h is %0d, the testbench derives %0d", word, value,
               cfg.p);
      meta_int($sformatf("figures.%0d.ii", i), value);
      if (value != cfg.ii)
        $fatal(1, "lsd_tb: meta.json II of 0x%08h is %0d, the testbench derives %0d", word, value,
               cfg.ii);
    end
  endtask

  task automatic meta_bool(input string path, output bit value);
    if (!meta.exists(path)) $fatal(1, "lsd_tb: meta.json has no %s", path);
    if (meta[path] != "true" && meta[path] != "false")
      $fatal(1, "lsd_tb: meta.json %s is not a boolean: %s", path, meta[path]);
    value = (meta[path] == "true");
  endtask

  task automatic expect_meta(input string path, input int value);
    int stored;
    meta_int(path, stored);
    if (stored != value)
      fail($sformatf("meta.json %s is %0d, the testbench derives %0d", path, stored, value));
  endtask

  // Epoch boundaries from meta.json
  task automatic read_epochs();
    int count = 0;
    int chan = 0;
    int vector = 0;
    int write = 0;
    int job = 0;
    while (meta.exists($sformatf("epochs.%0d.end", count))) count++;
    if (count == 0) $fatal(1, "lsd_tb: meta.json lists no epochs");
    for (int e = 0; e < count; e++) begin
      epoch_t epoch;
      epoch.finish = meta[$sformatf("epochs.%0d.end", e)];
      if (epoch.finish != "none" && epoch.finish != "flush" && epoch.finish != "reset")
        $fatal(1, "lsd_tb: epoch %0d ends with unknown %s", e, epoch.finish);
      if (epoch.finish != "none" && e == count - 1)
        $fatal(1, "lsd_tb: the last epoch must run to its end");
      if (!meta.exists($sformatf("epochs.%0d.release", e)))
        $fatal(1, "lsd_tb: meta.json gives no release for epoch %0d", e);
      epoch.release_kind = meta[$sformatf("epochs.%0d.release", e)];
      if (epoch.release_kind != "none" && epoch.release_kind != "cycle0"
          && epoch.release_kind != "in_reset" && epoch.release_kind != "held")
        $fatal(1, "lsd_tb: epoch %0d has unknown release %s", e, epoch.release_kind);
      if (e > 0 && (epoch.release_kind == "none") == (epochs[e-1].finish == "reset"))
        $fatal(1, "lsd_tb: epoch %0d has release %s", e, epoch.release_kind);
      if (e == 0 && epoch.release_kind == "held")
        $fatal(1, "lsd_tb: the power-on reset has no traffic to hold across it");
      meta_int($sformatf("epochs.%0d.take", e), epoch.take);
      meta_int($sformatf("epochs.%0d.jobs", e), epoch.jobs);
      meta_int($sformatf("epochs.%0d.channel_beats", e), epoch.chan_beats);
      meta_int($sformatf("epochs.%0d.vector_beats", e), epoch.vectors);
      meta_int($sformatf("epochs.%0d.apb_writes", e), epoch.writes);
      epoch.first_job = job;
      epoch.first_chan = chan;
      epoch.first_vector = vector;
      epoch.first_write = write;
      epoch.parity_known = 1;
      epoch.flush_cycle = -1;
      epoch.drain_cycle = -1;
      epoch.reset_cycle = -1;
      epoch.chan_jobs_done = epoch.jobs;
      epoch.taken = epoch.vectors;
      if (epoch.finish == "flush") epoch.taken = epoch.take + 1;
      if (epoch.finish != "none" && (epoch.take < 1 || epoch.take >= epoch.vectors))
        $fatal(1, "lsd_tb: epoch %0d must take 1 to %0d beats", e, epoch.vectors - 1);
      job += epoch.jobs;
      chan += epoch.chan_beats;
      vector += epoch.vectors;
      write += epoch.writes;
      epochs.push_back(epoch);
    end
    if (chan != chan_source.beats() || vector != vec_source.beats() || write != apb_address.size())
      $fatal(1, "lsd_tb: the epochs of meta.json do not add up to the case files");
  endtask

  // Jobs, matrix framing and loaded subcarriers from the stimulus, by the rules of the interface
  // document, so that the error counters and error flags can be predicted. Job numbers restart
  // in every epoch, and the table returns to its reset values after a reset.
  task automatic derive_jobs();
    int job = -1;
    int vector_jobs = 0;
    int errors_before;

    for (int e = 0; e < epochs.size(); e++) begin
      bit   job_open = 0;
      int   rows = 0;
      int   current = 0;
      job_t cfg;
      errors_before = expected_short + expected_index + expected_dup + expected_unloaded;
      if (e == 0 || epochs[e-1].finish == "reset") begin
        for (int i = 0; i < TableEntries; i++) cfg_table[i] = CfgReset;
        expected_short = 0;
        expected_index = 0;
        expected_dup = 0;
        expected_unloaded = 0;
        refused_writes = 0;
        errors_before = 0;
        counted_from = e;
      end
      for (int i = epochs[e].first_write; i < epochs[e].first_write + epochs[e].writes; i++) begin
        logic [3:0] entry = apb_address[i][7:4];
        if (cfg_legal(apb_data[i])) cfg_table[entry] = apb_data[i] & CfgMask;
        else refused_writes++;
      end

      for (int i = epochs[e].first_chan; i < epochs[e].first_chan + epochs[e].chan_beats; i++) begin
        int subcarrier = int'(chan_source.beat_user[i][9:0]);
        if (subcarrier >= StoreDepth)
          $fatal(
              1, "lsd_tb: channel beat %0d uses subcarrier %0d beyond STORE_DEPTH", i, subcarrier
          );
        if (!job_open) begin
          logic [3:0] entry = chan_source.beat_user[i][13:10];
          job++;
          cfg = figures(int'(entry), cfg_table[entry]);
          cfg.epoch = e;
          cfg.number = job - epochs[e].first_job;
          meta_bool($sformatf("jobs.%0d.sync", job), cfg.sync);
          meta_int($sformatf("jobs.%0d.sync_parity", job), cfg.sync_parity);
          jobs.push_back(cfg);
          job_open = 1;
          rows = 0;
        end
        if (rows > 0 && subcarrier != current) begin
          expected_index++;
          rows = 0;
        end
        if (rows == 0) current = subcarrier;
        rows++;
        if (rows == cfg.nr) begin
          if (loaded.exists(loaded_key(job, subcarrier))) expected_dup++;
          loaded[loaded_key(job, subcarrier)] = 1;
          rows = 0;
        end
        if (chan_source.beat_last[i]) begin
          if (rows > 0) expected_short++;
          job_open = 0;
        end
      end
      if (job_open) $fatal(1, "lsd_tb: the channel stream of epoch %0d ends inside a job", e);
      if (job + 1 != epochs[e].first_job + epochs[e].jobs)
        $fatal(
            1,
            "lsd_tb: epoch %0d holds %0d channel jobs, meta.json says %0d",
            e,
            job + 1 - epochs[e].first_job,
            epochs[e].jobs
        );

      for (
          int v = epochs[e].first_vector; v < epochs[e].first_vector + epochs[e].vectors; v++
      ) begin
        int subcarrier = int'(vec_source.beat_user[v]);
        if (subcarrier >= StoreDepth)
          $fatal(1, "lsd_tb: vector %0d uses subcarrier %0d beyond STORE_DEPTH", v, subcarrier);
        if (vector_jobs > job) $fatal(1, "lsd_tb: vector %0d belongs to a job without channels", v);
        vector_job.push_back(vector_jobs);
        if (!loaded.exists(loaded_key(vector_jobs, subcarrier))) expected_unloaded++;
        if (vec_source.beat_last[v]) vector_jobs++;
      end
      if (vector_jobs != job + 1)
        $fatal(
            1,
            "lsd_tb: epoch %0d ends with %0d channel jobs but %0d vector jobs",
            e,
            job + 1,
            vector_jobs
        );

      // An interrupted epoch only counts what it took, so it must be free of errors
      if (epochs[e].finish != "none"
          && expected_short + expected_index + expected_dup + expected_unloaded != errors_before)
        $fatal(1, "lsd_tb: epoch %0d is interrupted and must not hold framing or vector errors", e);
      for (int j = epochs[e].first_job; j <= job; j++)
      if (jobs[j].sync && epochs[e].finish != "none")
        $fatal(1, "lsd_tb: job %0d waits for its banks in an interrupted epoch", j);
    end
  endtask

  // The model's figures and flags must agree with the derivation above
  task automatic check_case();
    int value;
    bit flag;
    meta_int("num_cores", value);
    if (value != NumCores)
      $fatal(
          1, "lsd_tb: the case assumes %0d cores, the testbench is built for %0d", value, NumCores
      );
    meta_int("store_depth", value);
    if (value != StoreDepth)
      $fatal(
          1,
          "lsd_tb: the case assumes a store depth of %0d, the testbench is built for %0d",
          value,
          StoreDepth
      );
    expect_meta("channel_beats", chan_source.beats());
    expect_meta("vector_beats", vec_source.beats());
    expect_meta("llr_beats", expected_data.size());
    if (expected_data.size() != vec_source.beats())
      $fatal(
          1,
          "lsd_tb: llr.txt holds %0d beats for %0d vectors",
          expected_data.size(),
          vec_source.beats()
      );
    if (meta.exists($sformatf("jobs.%0d.cfg_index", jobs.size())))
      fail("meta.json lists more jobs than the channel stream holds");
    foreach (jobs[j]) begin
      expect_meta($sformatf("jobs.%0d.cfg_index", j), jobs[j].cfg_index);
      expect_meta($sformatf("jobs.%0d.p", j), jobs[j].p);
      expect_meta($sformatf("jobs.%0d.ii", j), jobs[j].ii);
      expect_meta($sformatf("jobs.%0d.l", j), jobs[j].l);
      expect_meta($sformatf("jobs.%0d.epoch", j), jobs[j].epoch);
    end
    for (int v = 0; v < vec_source.beats(); v++) begin
      bit   is_loaded = loaded.exists(loaded_key(vector_job[v], int'(vec_source.beat_user[v])));
      job_t cfg = jobs[vector_job[v]];
      expect_meta($sformatf("vectors.%0d.job", v), vector_job[v]);
      expect_meta($sformatf("vectors.%0d.cfg_index", v), cfg.cfg_index);
      expect_meta($sformatf("vectors.%0d.l", v), cfg.l);
      meta_int($sformatf("vectors.%0d.segment", v), value);
      expected_segment.push_back(value);
      meta_int($sformatf("vectors.%0d.accept0", v), value);
      expected_offset[0].push_back(value);
      meta_int($sformatf("vectors.%0d.accept1", v), value);
      expected_offset[1].push_back(value);
      meta_bool($sformatf("vectors.%0d.loaded", v), flag);
      if (flag != is_loaded)
        fail($sformatf(
             "vector=%0d meta.json loaded=%0d, the testbench derives %0d", v, flag, is_loaded));
      if (expected_latency[v] != cfg.l)
        fail($sformatf(
             "vector=%0d llr.txt latency %0d, the formula gives %0d", v, expected_latency[v], cfg.l
             ));
      if (expected_user[v] != {!is_loaded, vec_source.beat_user[v]}
          || expected_last[v] != vec_source.beat_last[v])
        fail($sformatf(
             "vector=%0d llr.txt %s disagrees with vec.txt",
             v,
             beat_text(
                 expected_data[v], expected_user[v], expected_last[v]
             )
             ));
    end
  endtask

  // Register access with checks
  task automatic write_register(input logic [11:0] address, input logic [31:0] data,
                                input bit error_expected);
    logic error;
    apb.write(address, data, error);
    if (error !== error_expected)
      fail($sformatf(
           "APB write 0x%03h=0x%08h pslverr expected %0d got %0d",
           address,
           data,
           error_expected,
           error
           ));
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb.read(address, data, error);
    if (error !== 1'b0) fail($sformatf("APB read 0x%03h gave pslverr", address));
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] mask,
                                 input logic [31:0] value, input string what);
    logic [31:0] data;
    read_register(address, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "%s: register 0x%03h expected 0x%08h got 0x%08h (mask 0x%08h)",
           what,
           address,
           value & mask,
           data & mask,
           mask
           ));
  endtask

  task automatic check_entry(input int entry, input logic [31:0] word, input string what);
    job_t cfg = figures(entry, word);
    logic [11:0] base = RegCfgBase + 12'(16 * entry);
    expect_register(base, 32'hFFFF_FFFF, word, {what, " CFG"});
    expect_register(base + 12'h4, 32'hFFFF_FFFF, cfg.p, {what, " P"});
    expect_register(base + 12'h8, 32'hFFFF_FFFF, cfg.ii, {what, " II"});
    expect_register(base + 12'hC, 32'hFFFF_FFFF, cfg.l, {what, " L"});
  endtask

  // Reset: every ready, valid and irq output must stay low while rst_n is low and both input
  // tready and pready in cycle 0. With hold the reset stays asserted for the first epoch to
  // release it.
  task automatic reset_design(input bit hold);
    #1ns;
    rst_n = 1'b0;
    @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      if (s_axis_chan_tready !== 1'b0 || s_axis_vec_tready !== 1'b0 || m_axis_llr_tvalid !== 1'b0
          || pready !== 1'b0 || irq !== 1'b0)
        fail($sformatf(
             "output high in reset: chan_tready=%b vec_tready=%b llr_tvalid=%b pready=%b irq=%b",
             s_axis_chan_tready,
             s_axis_vec_tready,
             m_axis_llr_tvalid,
             pready,
             irq
             ));
    end
    if (hold) return;
    rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        check_cycle0_outputs();
      end
    join_none
  endtask

  // Writes of one epoch, each written entry read back with its figures
  logic [31:0] live_table[TableEntries];

  task automatic write_entries(input int e);
    for (int i = epochs[e].first_write; i < epochs[e].first_write + epochs[e].writes; i++) begin
      logic [3:0] entry = apb_address[i][7:4];
      write_register(apb_address[i], apb_data[i], !cfg_legal(apb_data[i]));
      if (cfg_legal(apb_data[i])) live_table[entry] = apb_data[i] & CfgMask;
    end
    for (int i = epochs[e].first_write; i < epochs[e].first_write + epochs[e].writes; i++) begin
      logic [3:0] entry = apb_address[i][7:4];
      check_entry(int'(entry), live_table[entry], $sformatf("entry %0d after configuration", entry
                  ));
    end
    for (int j = epochs[e].first_job; j < epochs[e].first_job + epochs[e].jobs; j++) begin
      logic [11:0] base = RegCfgBase + 12'(16 * jobs[j].cfg_index);
      string what = $sformatf("job %0d from meta.json", j);
      int value;
      meta_int($sformatf("jobs.%0d.p", j), value);
      expect_register(base + 12'h4, 32'hFFFF_FFFF, value, {what, " P"});
      meta_int($sformatf("jobs.%0d.ii", j), value);
      expect_register(base + 12'h8, 32'hFFFF_FFFF, value, {what, " II"});
      meta_int($sformatf("jobs.%0d.l", j), value);
      expect_register(base + 12'hC, 32'hFFFF_FFFF, value, {what, " L"});
    end
  endtask

  task automatic configure();
    logic [31:0] params;
    params = {8'd0, 8'(TableEntries), 8'($clog2(StoreDepth)), 8'(NumCores)};
    expect_register(RegId, 32'hFFFF_FFFF, IdValue, "ID");
    expect_register(RegParams, 32'hFFFF_FFFF, params, "PARAMS");
    expect_register(RegStatus, 32'h0000_003F, 32'h0, "STATUS after reset");
    for (int i = 0; i < TableEntries; i++) begin
      check_entry(i, CfgReset, $sformatf("entry %0d after reset", i));
      live_table[i] = CfgReset;
    end
    write_entries(0);

    // Interrupts stay masked until the end
    write_register(RegIrqEnable, 32'h0, 1'b0);
    irq_must_be_low = 1;
  endtask

  // LLR stream, checked beat by beat as it arrives
  task automatic check_beat(input int index, input int e);
    logic [255:0] data = llr_sink.beat_data[index];
    logic [10:0] user = llr_sink.beat_user[index];
    logic last = llr_sink.beat_last[index];
    int local_number = index - epochs[e].llr_base;
    int vector = epochs[e].first_vector + local_number;
    int handshake = epochs[e].vec_base + local_number;
    int entry;
    int expected;
    bit exact;
    longint accepted;
    longint latency;
    longint presented;
    string want;
    string got;

    if (local_number >= epochs[e].taken) begin
      fail($sformatf(
           "surplus LLR beat %s in epoch %0d, %0d expected",
           beat_text(
               data, user, last
           ),
           e,
           epochs[e].taken
           ));
      return;
    end
    entry = jobs[vector_job[vector]].cfg_index;
    expected = expected_latency[vector];

    if (data !== expected_data[vector] || user !== expected_user[vector]
        || last !== expected_last[vector]) begin
      want = beat_text(expected_data[vector], expected_user[vector], expected_last[vector]);
      got  = beat_text(data, user, last);
      content_failures++;
      fail($sformatf("vector=%0d expected %s got %s", vector, want, got));
    end

    if (handshake >= vec_source.accepted()) begin
      fail($sformatf("vector=%0d LLR beat taken before its vector was accepted", vector));
      return;
    end
    accepted = longint'(vec_source.handshake_cycle[handshake]);
    latency = longint'(llr_sink.handshake_cycle[index]) - accepted;
    presented = longint'(llr_sink.present_cycle[index]) - accepted;

    // The beat held over a flush waited on tready, so only its earliest time is known
    exact = !random_ready && !(epochs[e].finish == "flush" && local_number >= epochs[e].take);
    if (exact && latency != longint'(expected)) begin
      latency_failures++;
      fail($sformatf(
           "vector=%0d latency expected %0d got %0d (accepted in cycle %0d)",
           vector,
           expected,
           latency,
           accepted
           ));
    end
    if (presented < longint'(expected)) begin
      latency_failures++;
      fail($sformatf(
           "vector=%0d presented %0d cycles after acceptance, before L=%0d",
           vector,
           presented,
           expected
           ));
    end

    if (!latency_count.exists(entry)) begin
      latency_min[entry]   = int'(latency);
      latency_max[entry]   = int'(latency);
      latency_count[entry] = 0;
    end
    latency_word[entry] = jobs[vector_job[vector]].word;
    if (!exact) return;
    if (int'(latency) < latency_min[entry]) latency_min[entry] = int'(latency);
    if (int'(latency) > latency_max[entry]) latency_max[entry] = int'(latency);
    latency_count[entry]++;
    beats_checked++;
  endtask

  task automatic collect_llr(input int e);
    forever begin
      @(posedge clk);
      while (llr_checked < llr_sink.received()) begin
        check_beat(llr_checked, e);
        llr_checked++;
      end
      if (epoch_over) break;
      if (epochs[e].finish == "none" && llr_checked - epochs[e].llr_base >= epochs[e].vectors)
        break;
    end
  endtask

  // Acceptance times against the acceptance rule of the interface document. With tready held
  // high every cycle is an advance cycle, so the slot parities and conditions 2 to 5 can be
  // checked in clock cycles. After a stall of the output the slot parity is unknown, and under
  // backpressure only condition 1 is checked. Vectors taken during a flush are not counted.
  function automatic bit same_job_behind(input int v, input int n);
    for (int back = 1; back <= 4 * NumCores && back <= n; back++)
    if (jobs[vector_job[v-back]].word != jobs[vector_job[v]].word) return 0;
    return vector_job[v] == vector_job[v-1];
  endfunction

  task automatic check_acceptance(input int e);
    int accept[$];
    int context_time[$];
    int slot_end[$];
    int count = vec_source.accepted() - epochs[e].vec_base;
    int segment_first = 0;
    int segment_parity = 0;
    bit exact = !random_ready && gap_percent == 0;
    if (count > epochs[e].vectors) count = epochs[e].vectors;
    for (int n = 0; n < count; n++) begin
      int   v = epochs[e].first_vector + n;
      int   handshake = epochs[e].vec_base + n;
      job_t cfg = jobs[vector_job[v]];
      int   a = int'(vec_source.handshake_cycle[handshake]);
      int   t = a + cfg.nt + 6;
      int   slot = (n / NumCores) % 2;
      int   s = t + 12 + ((t + 12 + slot) % 2);
      // A vector accepted while the sink drains ahead of a short flush waited on the freeze, so
      // only the lower bounds of the rule hold for it
      bit   drained = epochs[e].drain_cycle >= 0 && longint'(a) >= epochs[e].drain_cycle;
      if (epochs[e].flush_cycle >= 0 && longint'(a) >= epochs[e].flush_cycle) break;
      accept.push_back(a);
      context_time.push_back(t);
      slot_end.push_back(s + 2 * cfg.p);
      vectors_accepted++;

      // Cycles that the model predicts after a job that waited for its banks
      if (exact && !drained && expected_segment[v] >= 0) begin
        int present = int'(vec_source.present_cycle[handshake]);
        if (n == 0 || expected_segment[v] != expected_segment[v-1]) begin
          segment_first  = a;
          segment_parity = a % 2;
          if (a != present)
            fail($sformatf(
                 "vector=%0d opens a job with its banks READY, presented in cycle %0d, accepted in %0d",
                 v,
                 present,
                 a
                 ));
        end else begin
          int want = segment_first + expected_offset[segment_parity][v];
          int other = segment_first + expected_offset[1-segment_parity][v];
          if (a != want && !(a == other && !epochs[e].parity_known))
            fail($sformatf(
                 "vector=%0d acceptance expected cycle %0d got %0d (segment opened in cycle %0d)",
                 v,
                 want,
                 a,
                 segment_first
                 ));
          else exact_accepts++;
        end
      end

      if (n == 0) continue;
      begin
        job_t previous = jobs[vector_job[v-1]];
        int   present = int'(vec_source.present_cycle[handshake]);
        int   earliest = accept[n-1] + previous.ii;
        if (a < earliest)
          fail($sformatf(
               "vector=%0d accepted in cycle %0d, condition 1 allows %0d at the earliest",
               v,
               a,
               earliest
               ));
        if (random_ready) continue;
        if (present > earliest) earliest = present;
        // Only condition 1 binds once the vectors of the same core before it share the job
        if (same_job_behind(v, n) && a != earliest && !drained)
          fail($sformatf(
               "vector=%0d accepted in cycle %0d, expected %0d within its job", v, a, earliest));
        if (!epochs[e].parity_known) continue;
        if (n >= 2 * NumCores && s < slot_end[n-2*NumCores])
          fail($sformatf("vector=%0d accepted in cycle %0d breaks condition 2", v, a));
        if (n >= 4 * NumCores && t < slot_end[n-4*NumCores])
          fail($sformatf("vector=%0d accepted in cycle %0d breaks condition 3", v, a));
        if (n >= NumCores
            && t < context_time[n-NumCores] + (jobs[vector_job[v-NumCores]].s1 + 1) / 2)
          fail($sformatf("vector=%0d accepted in cycle %0d breaks condition 4", v, a));
        if (a + cfg.l < accept[n-1] + previous.l + cfg.nt)
          fail($sformatf("vector=%0d accepted in cycle %0d breaks condition 5", v, a));
      end
    end

    // Steady-state rate over the second half of the vectors taken, which a flush can cut short
    if (exact && accept.size() >= 64) begin
      int  taken = accept.size();
      int  first = taken / 2;
      real rate = real'(accept[taken-1] - accept[first]) / real'(taken - 1 - first);
      $display(
          "lsd_tb: epoch %0d accepts one vector every %0.3f cycles over vectors %0d to %0d, %0.2f million vectors per second at 400 MHz",
          e, rate, first, taken - 1, 400.0 / rate);
      if (required_rate > 0 && rate != real'(required_rate))
        fail($sformatf(
             "epoch %0d throughput expected one vector every %0d cycles got %0.3f",
             e,
             required_rate,
             rate
             ));
      measured_rate = rate;
    end
  endtask

  // Handshake record for the model's acceptance check. The model follows the output buffer from
  // tready, so every epoch also gets tready of each of its cycles and its LLR handshakes.
  task automatic write_trace();
    int fd;
    if (trace_path == "") return;
    fd = $fopen(trace_path, "w");
    if (fd == 0) $fatal(1, "lsd_tb: cannot write %s", trace_path);
    for (int e = 0; e < epochs.size(); e++) begin
      int chan_end = (e + 1 < epochs.size()) ? epochs[e+1].chan_base : chan_source.accepted();
      int vec_end = (e + 1 < epochs.size()) ? epochs[e+1].vec_base : vec_source.accepted();
      int llr_end = (e + 1 < epochs.size()) ? epochs[e+1].llr_base : llr_sink.received();
      int segment = epochs[e].ready_segment;
      int first = llr_sink.ready_segment[segment];
      int last = (segment + 1 < llr_sink.ready_segment.size()) ?
          llr_sink.ready_segment[segment+1] : llr_sink.ready_log.size();
      longint stop = -1;
      longint stall = -1;
      if (llr_sink.stall_cycle.size() > epochs[e].stall_base)
        stall = longint'(llr_sink.stall_cycle[epochs[e].stall_base]);
      if (epochs[e].finish == "flush") stop = epochs[e].flush_cycle;
      if (epochs[e].finish == "reset") stop = epochs[e].reset_cycle;
      if (e + 1 < epochs.size() && epochs[e+1].ready_segment == segment)
        last = first + int'(epochs[e+1].start_cycle);
      $fdisplay(fd, "epoch %0d stall %0d stop %0d parity %0d", e, stall, stop,
                epochs[e].parity_known ? 0 : -1);
      for (int i = epochs[e].chan_base; i < chan_end; i++)
        $fdisplay(fd, "chan %0d %0d %0d", i - epochs[e].chan_base, chan_source.present_cycle[i],
                  chan_source.handshake_cycle[i]);
      for (int i = epochs[e].vec_base; i < vec_end; i++)
        $fdisplay(fd, "vec %0d %0d %0d", i - epochs[e].vec_base, vec_source.present_cycle[i],
                  vec_source.handshake_cycle[i]);
      if (epochs[e].finish != "none" && vec_source.abandoned.exists(vec_end))
        $fdisplay(fd, "pending %0d %0d", vec_end - epochs[e].vec_base,
                  vec_source.abandoned[vec_end]);
      for (int i = epochs[e].llr_base; i < llr_end; i++)
        $fdisplay(fd, "llr %0d %0d", i - epochs[e].llr_base, llr_sink.handshake_cycle[i]);
      for (int i = first + int'(epochs[e].start_cycle); i < last; i += 64) begin
        string bits = "";
        for (int j = i; j < i + 64 && j < last; j++)
          bits = {bits, llr_sink.ready_log[j] ? "1" : "0"};
        $fdisplay(fd, "ready %0d %s", i - first, bits);
      end
    end
    $fdisplay(fd, "end");
    $fclose(fd);
  endtask

  task automatic check_final_registers();
    logic [31:0] status;
    int beats = 0;
    int chan_jobs = 0;
    int vec_jobs = 0;
    bit any_error = (expected_short + expected_index + expected_dup + expected_unloaded
                     + refused_writes) > 0;
    for (int e = counted_from; e < epochs.size(); e++) begin
      beats += epochs[e].taken;
      chan_jobs += epochs[e].chan_jobs_done;
      for (int n = 0; n < epochs[e].taken; n++)
      if (expected_last[epochs[e].first_vector+n]) vec_jobs++;
    end
    expect_register(RegVecCount, 32'hFFFF_FFFF, beats, "VEC_COUNT");
    expect_register(RegChanJobs, 32'hFFFF_FFFF, chan_jobs, "CHAN_JOBS");
    expect_register(RegVecJobs, 32'hFFFF_FFFF, vec_jobs, "VEC_JOBS");
    expect_register(RegErrShort, 32'h0000_FFFF, expected_short, "ERR_SHORT");
    expect_register(RegErrIndex, 32'h0000_FFFF, expected_index, "ERR_INDEX");
    expect_register(RegErrDup, 32'h0000_FFFF, expected_dup, "ERR_DUP");
    expect_register(RegErrUnloaded, 32'h0000_FFFF, expected_unloaded, "ERR_UNLOADED");
    expect_register(RegErrApb, 32'h0000_FFFF, refused_writes, "ERR_APB");
    read_register(RegStatus, status);
    if (status[5:4] != 2'b00)
      fail($sformatf("STATUS 0x%08h shows BUSY or FLUSHED at the end", status));
    expect_register(RegIrqStatus, 32'h0000_0003, {30'd0, any_error, vec_jobs > 0}, "IRQ_STATUS");

    // irq follows IRQ_STATUS & IRQ_ENABLE, one source at a time
    irq_must_be_low = 0;
    write_register(RegIrqEnable, 32'h2, 1'b0);
    repeat (2) @(posedge clk);
    if (irq !== any_error)
      fail($sformatf("irq %b with IRQ_ENABLE=ERROR, expected %b", irq, any_error));
    write_register(RegIrqEnable, 32'h1, 1'b0);
    repeat (2) @(posedge clk);
    if (irq !== (vec_jobs > 0))
      fail($sformatf("irq %b with IRQ_ENABLE=JOB_DONE, expected %b", irq, vec_jobs > 0));
    write_register(RegIrqEnable, 32'h3, 1'b0);
    write_register(RegIrqStatus, 32'h3, 1'b0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");
    expect_register(RegIrqStatus, 32'h0000_0003, 32'h0, "IRQ_STATUS after clearing");

    // Error counters clear on any write
    if (any_error) begin
      for (logic [11:0] address = RegErrShort; address <= RegErrApb; address += 12'h4) begin
        write_register(address, 32'h0, 1'b0);
        expect_register(address, 32'h0000_FFFF, 32'h0, "error counter after a write");
      end
    end
  endtask

  // VEC_COUNT, VEC_JOBS and CHAN_JOBS against the handshakes that the models recorded since the
  // last reset. A flush discards beats that the models count, so such runs are left out.
  task automatic check_model_counts();
    int first = counted_from;
    int llr_beats = llr_sink.received() - epochs[first].llr_base;
    int vectors = vec_source.accepted() - epochs[first].vec_base;
    int llr_jobs = 0;
    int chan_jobs = 0;
    for (int e = first; e < epochs.size(); e++) if (epochs[e].finish == "flush") return;
    for (int i = epochs[first].llr_base; i < llr_sink.received(); i++)
      if (llr_sink.beat_last[i]) llr_jobs++;
    for (int i = 0; i < chan_source.accepted() - epochs[first].chan_base; i++)
      if (chan_source.beat_last[epochs[first].first_chan+i]) chan_jobs++;
    expect_register(RegVecCount, 32'hFFFF_FFFF, llr_beats, "VEC_COUNT against the sink's beats");
    expect_register(RegVecCount, 32'hFFFF_FFFF, vectors, "VEC_COUNT against the vectors taken");
    expect_register(RegVecJobs, 32'hFFFF_FFFF, llr_jobs, "VEC_JOBS against the sink's last beats");
    expect_register(RegChanJobs, 32'hFFFF_FFFF, chan_jobs,
                    "CHAN_JOBS against the channel jobs taken");
    $display("lsd_tb: since the last reset the models took %0d channel jobs, %0d vectors and %0d LLR beats in %0d jobs",
             chan_jobs, vectors, llr_beats, llr_jobs);
  endtask

  function automatic string progress();
    return $sformatf(
        "channel beats %0d of %0d, vectors %0d of %0d, LLR beats %0d of %0d",
        chan_source.accepted(),
        chan_source.beats(),
        vec_source.accepted(),
        vec_source.beats(),
        llr_sink.received(),
        expected_data.size()
    );
  endfunction

  // Flush cycles by the state of the advance tree, read from the design
  int flush_cycles;
  int flush_frozen_cycles;
  int flush_window_cycles;
  bit leaves_low;
  bit leaves_high;

  // A netlist keeps none of these names, so short flushes run on the RTL only
`ifndef LSD_NETLIST
  assign leaves_low = (dut.core_advance == '0) && (dut.dispatch_advance == '0) &&
      (dut.store_advance == '0) && (dut.rotate_advance == '0) && (dut.backend_advance == '0) &&
      (dut.outbuf_advance == '0);
  assign leaves_high = (&dut.core_advance) && (&dut.dispatch_advance) && (&dut.store_advance) &&
      (&dut.rotate_advance) && (&dut.backend_advance) && (&dut.outbuf_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_cycles <= 0;
      flush_frozen_cycles <= 0;
      flush_window_cycles <= 0;
    end else if (dut.regs_flush) begin
      flush_cycles <= flush_cycles + 1;
      if (leaves_low) flush_frozen_cycles <= flush_frozen_cycles + 1;
      if (!dut.advance_lead && leaves_high) flush_window_cycles <= flush_window_cycles + 1;
    end
  end
`else
  assign leaves_low  = 1'b0;
  assign leaves_high = 1'b0;
  initial begin
    flush_cycles = 0;
    flush_frozen_cycles = 0;
    flush_window_cycles = 0;
  end
`endif

  // Watchdog and masked interrupt
  always @(posedge clk) begin
    if (rst_n && irq_must_be_low && irq === 1'b1) fail("irq high while IRQ_ENABLE is zero");
    if (rst_n && cycle >= timeout)
      $fatal(
          1,
          "FAIL test=%s case=%s seed=%0d timeout after %0d cycles, %s",
          test_name,
          case_name,
          seed,
          timeout,
          progress()
      );
  end

  // Epoch control

  task automatic read_status(output logic [31:0] status, output logic [31:0] bank0_job,
                             output logic [31:0] bank1_job);
    read_register(RegStatus, status);
    read_register(RegBank0Job, bank0_job);
    read_register(RegBank1Job, bank1_job);
  endtask

  // Holds the vectors of a job until everything before it has left and the banks of the job
  // and of the next one are READY, so that the acceptance cycles follow from the rule alone
  task automatic wait_for_banks(input int e, input int job);
    int number = jobs[job].number;
    bit pair = number + 1 < epochs[e].jobs;
    int earlier = 0;
    longint polls = 0;
    logic [31:0] status;
    logic [31:0] owner[2];
    for (int v = epochs[e].first_vector; vector_job[v] < job; v++) earlier++;
    while (llr_sink.received() < epochs[e].llr_base + earlier) @(posedge clk);
    forever begin
      bit ready;
      read_status(status, owner[0], owner[1]);
      ready = status[2*(number%2)+:2] == 2'd2 && owner[number%2][15:0] == 16'(number);
      if (pair)
        ready &= status[2*((number+1)%2)+:2] == 2'd2 && owner[(number+1)%2][15:0] == 16'(number + 1);
      if (ready) break;
      polls++;
      if (polls == 2000) begin
        fail($sformatf(
             "job %0d (number %0d in epoch %0d) waits for its banks, STATUS 0x%08h BANK0_JOB %0d BANK1_JOB %0d",
             job,
             number,
             e,
             status,
             owner[0][15:0],
             owner[1][15:0]
             ));
        break;
      end
    end
  endtask

  task automatic drive_vectors(input int e);
    int next = epochs[e].first_vector;
    int stop = epochs[e].first_vector + epochs[e].vectors;
    for (int j = epochs[e].first_job; j < epochs[e].first_job + epochs[e].jobs; j++) begin
      int first = next;
      if (!jobs[j].sync) continue;
      while (first < stop && vector_job[first] < j) first++;
      if (first > next) begin
        vec_source.send_range(next, first - next);
        if (vec_source.aborted) return;
      end
      wait_for_banks(e, j);

      // The source presents its first beat in the cycle after the one it is started in
      if (jobs[j].sync_parity >= 0) begin
        @(posedge clk);
        #200ps;
        if (int'((cycle + 64'd1) % 64'd2) != jobs[j].sync_parity) begin
          @(posedge clk);
          #200ps;
        end
      end
      next = first;
    end
    if (stop > next) vec_source.send_range(next, stop - next);
  endtask

  // Bank states expected while the traffic of a flushed epoch is stalled
  task automatic check_stalled_banks(input int e);
    logic [31:0] status;
    logic [31:0] owner[2];
    int started = 0;
    int complete = 0;
    int vector_number = vec_source.accepted() - epochs[e].vec_base;
    int active_job = jobs[vector_job[epochs[e].first_vector+vector_number]].number;
    int begun = 0;
    for (int i = epochs[e].first_chan; i < epochs[e].first_chan + epochs[e].chan_beats; i++) begin
      if (i - epochs[e].first_chan >= chan_source.accepted() - epochs[e].chan_base) break;
      if (i == epochs[e].first_chan || chan_source.beat_last[i-1]) started++;
      if (chan_source.beat_last[i]) complete++;
    end
    for (int v = epochs[e].first_vector; v < epochs[e].first_vector + vector_number; v++)
      if (jobs[vector_job[v]].number == active_job) begun++;
    epochs[e].chan_jobs_done = complete;
    read_status(status, owner[0], owner[1]);
    for (int bank = 0; bank < 2; bank++) begin
      int owner_job = -1;
      logic [1:0] state = 2'd0;
      for (int j = 0; j < started; j++) if (j % 2 == bank) owner_job = j;
      if (owner_job >= 0 && owner_job >= active_job) begin
        if (owner_job >= complete) state = 2'd1;
        else if (owner_job == active_job && begun > 0) state = 2'd3;
        else state = 2'd2;
      end
      if (status[2*bank+:2] != state)
        fail($sformatf(
             "bank %0d state before the flush expected %0d got %0d (STATUS 0x%08h)",
             bank,
             state,
             status[2*bank+:2],
             status
             ));
      if (state != 2'd0 && owner[bank][15:0] != 16'(owner_job))
        fail($sformatf(
             "BANK%0d_JOB before the flush expected %0d got %0d", bank, owner_job, owner[bank][15:0]
             ));
    end
  endtask

  // Flush with a beat stalled on every stream: the sink holds tready low after its share of
  // beats, which in turn stops the vector input, and the channel input waits for a bank
  task automatic flush_epoch(input int e);
    logic [31:0] status;
    int polls = 0;
    int pulse_cycles;
    int pulse_frozen;
    int pulse_window;
    while (!(llr_sink.received() == epochs[e].llr_base + epochs[e].take && m_axis_llr_tvalid
             && vec_source.stalled_cycles() >= 150 && chan_source.stalled_cycles() >= 150)) begin
      @(posedge clk);
      if (vec_source.accepted() - epochs[e].vec_base >= epochs[e].vectors) begin
        fail("flush: every vector was accepted before the streams stalled");
        break;
      end
    end
    if (!vec_source.presenting || !chan_source.presenting || !m_axis_llr_tvalid)
      fail($sformatf(
           "flush: not every stream was stalled (vector %b, channel %b, LLR %b)",
           vec_source.presenting,
           chan_source.presenting,
           m_axis_llr_tvalid
           ));
    check_stalled_banks(e);

    // A short flush starts from a full output buffer with the path frozen and a beat waiting at
    // the back end's output. In the frozen form every leaf is low in every flush cycle. In the
    // window form the sink first takes three beats, so the leaves rise with the fill at five, the
    // waiting beat makes it six, and the flush lands while the lead is low and the leaves are
    // still high.
`ifndef LSD_NETLIST
    if (flush_pulse != "") begin
      if (dut.u_outbuf.count_q != 4'd8 || !leaves_low || !dut.beat_valid)
        fail($sformatf(
             "flush: expected a full buffer, a frozen path and a waiting beat (fill %0d, beat %b)",
             dut.u_outbuf.count_q,
             dut.beat_valid
             ));
      if (flush_pulse == "window") begin
        epochs[e].drain_cycle = longint'(cycle);
        llr_sink.stop_after += 3;
        epochs[e].taken += 3;
        while (dut.u_outbuf.count_q != 4'd5) @(posedge clk);
      end
    end
`endif
    pulse_cycles = flush_cycles;
    pulse_frozen = flush_frozen_cycles;
    pulse_window = flush_window_cycles;

    vec_source.abort_request = 1;
    chan_source.abort_request = 1;
    write_register(RegCtrl, 32'h1, 1'b0);
    epochs[e].flush_cycle = longint'(cycle) - 1;
    if (flush_pulse != "") begin
      write_register(RegCtrl, 32'h0, 1'b0);
      repeat (2) @(posedge clk);
      pulse_cycles = flush_cycles - pulse_cycles;
      pulse_frozen = flush_frozen_cycles - pulse_frozen;
      pulse_window = flush_window_cycles - pulse_window;
      $display("lsd_tb: short flush of %0d cycles, %0d with every leaf low, %0d with the lead low",
               pulse_cycles, pulse_frozen, pulse_window);
      if (flush_pulse == "frozen" && (pulse_cycles == 0 || pulse_frozen != pulse_cycles))
        fail("flush: a leaf was high in a cycle of the short flush");
      if (flush_pulse == "window" && pulse_window == 0)
        fail("flush: no cycle of the short flush had the lead low and the leaves high");
    end

    // Inputs are ready from the cycle after the write, the LLR beat stays presented
    repeat (32) begin
      @(posedge clk);
      if (flush_pulse == "" && (s_axis_chan_tready !== 1'b1 || s_axis_vec_tready !== 1'b1))
        fail($sformatf(
             "flush: input tready low in cycle %0d (channel %b, vector %b)",
             cycle,
             s_axis_chan_tready,
             s_axis_vec_tready
             ));
      if (m_axis_llr_tvalid !== 1'b1)
        fail($sformatf("flush: the presented LLR beat was withdrawn in cycle %0d", cycle));
    end
    if (vec_source.presenting || chan_source.presenting)
      fail("flush: a stalled input beat was not taken");

    // The held beat goes out, then nothing more
    llr_sink.stop_after = -1;
    repeat (4 * max_latency + 256) @(posedge clk);
    if (llr_sink.received() != epochs[e].llr_base + epochs[e].taken)
      fail($sformatf(
           "flush: %0d LLR beats of the flushed epoch taken, expected %0d",
           llr_sink.received() - epochs[e].llr_base,
           epochs[e].taken
           ));
    if (flush_pulse != "") begin
      // FLUSH is already clear, so the block is idle with both banks FREE and FLUSHED low
      read_register(RegStatus, status);
      if (status[5:0] != 6'b00_0000)
        fail($sformatf("flush: STATUS 0x%08h, expected idle with both banks FREE", status));
    end else begin
      forever begin
        read_register(RegStatus, status);
        if (status[5] || polls == 1000) break;
        polls++;
      end
      if (status[5:0] != 6'b10_0000)
        fail($sformatf("flush: STATUS 0x%08h, expected FLUSHED with both banks FREE", status));
      write_register(RegCtrl, 32'h0, 1'b0);
    end
    expect_register(RegStatus, 32'h0000_0020, 32'h0, "FLUSHED after FLUSH is cleared");
    epoch_over = 1;
  endtask

  // Reset in mid-traffic. rst_n falls at a clock edge, so reset_cycle, the first cycle in reset,
  // is the one after the cycle that the edge closes.
  task automatic reset_epoch(input int e);
    while (llr_sink.received() < epochs[e].llr_base + epochs[e].take) @(posedge clk);
    if (vec_source.accepted() - epochs[e].vec_base >= epochs[e].vectors)
      fail("reset: every vector was already accepted, so the reset is not in mid-traffic");
    if (e + 1 < epochs.size() && epochs[e+1].release_kind == "held") begin
      hold_across_reset(e);
    end else begin
      @(posedge clk);
      epochs[e].reset_cycle = longint'(cycle) + 1;
      rst_n <= 1'b0;
    end
    epochs[e].chan_jobs_done = 0;
    repeat (6) begin
      @(posedge clk);
      check_reset_outputs();
    end
    epoch_over = 1;
  endtask

  // Held release: rst_n falls at the edge that closes a cycle in which the LLR beat is presented
  // and not taken and both inputs are refused. In that cycle the vector source, whose beat was
  // just taken, and the idle channel source offer the next epoch's first beats instead, and the
  // APB master starts the setup phase of the release entry's write. All three stay offered across
  // the reset. The cycle is chosen 50 ps after the edge that opens it, before the sink drives its
  // tready, so the sink's next tready is asked for.
  bit held_access_done;
  logic held_access_error;
  int held_ready_in_reset;
  int held_waits;

  function automatic bit hold_window(input int e);
    int taken = vec_source.accepted();
    if (taken == epochs[e].vec_base || vec_source.handshake_cycle[taken-1] != cycle - 64'd1)
      return 0;
    return s_axis_vec_tready === 1'b0 && s_axis_chan_tready === 1'b0 && !chan_source.presenting
        && m_axis_llr_tvalid === 1'b1 && !llr_sink.next_ready() && psel === 1'b0;
  endfunction

  task automatic hold_across_reset(input int e);
    int next = e + 1;
    longint limit;
    while (chan_source.accepted() - epochs[e].chan_base < epochs[e].chan_beats) @(posedge clk);
    limit = longint'(cycle) + 20000;
    forever begin
      @(posedge clk);
      #50ps;
      if (hold_window(e)) break;
      if (vec_source.accepted() - epochs[e].vec_base >= epochs[e].vectors
          || longint'(cycle) > limit) begin
        fail("reset: no cycle with a stalled LLR beat and both inputs refused after a vector");
        break;
      end
    end
    vec_source.abort_request = 1;
    llr_sink.ready_in_reset = 1;
    #100ps;
    if (vec_source.presenting) fail("reset: the vector source did not stop after its beat");
    chan_source.offer(epochs[next].first_chan);
    vec_source.offer(epochs[next].first_vector);
    held_access_done = 0;
    fork
      begin
        logic [31:0] unused_data;
        apb.access_across_reset(RegCfgBase + 12'(16 * release_entry), 1'b1, release_word, 1'b1,
                                unused_data, held_access_error, held_ready_in_reset, held_waits);
        held_access_done = 1;
      end
    join_none
    @(posedge clk);
    if (m_axis_llr_tvalid !== 1'b1 || m_axis_llr_tready !== 1'b0 || s_axis_chan_tready !== 1'b0
        || s_axis_vec_tready !== 1'b0)
      fail($sformatf(
           "reset: the cycle before it has llr_tvalid=%b llr_tready=%b chan_tready=%b vec_tready=%b",
           m_axis_llr_tvalid,
           m_axis_llr_tready,
           s_axis_chan_tready,
           s_axis_vec_tready
           ));
    epochs[e].reset_cycle = longint'(cycle) + 1;
    rst_n <= 1'b0;
    $display("lsd_tb: reset in cycle %0d with the next epoch's first beats and an APB write held",
             epochs[e].reset_cycle);
  endtask

  task automatic check_reset_outputs();
    if (s_axis_chan_tready !== 1'b0 || s_axis_vec_tready !== 1'b0 || m_axis_llr_tvalid !== 1'b0
        || pready !== 1'b0 || irq !== 1'b0)
      fail($sformatf(
           "output high in reset: chan_tready=%b vec_tready=%b llr_tvalid=%b pready=%b irq=%b",
           s_axis_chan_tready,
           s_axis_vec_tready,
           m_axis_llr_tvalid,
           pready,
           irq
           ));
  endtask

  // Nothing is taken in cycle 0, so both input tready and pready are low in it whatever is
  // offered. Called at the clock edge that closes cycle 0.
  task automatic check_cycle0_outputs();
    if (s_axis_chan_tready !== 1'b0 || s_axis_vec_tready !== 1'b0 || pready !== 1'b0)
      fail($sformatf(
           "ready high in cycle 0 after reset: chan_tready=%b vec_tready=%b pready=%b",
           s_axis_chan_tready,
           s_axis_vec_tready,
           pready
           ));
  endtask

  // Release with traffic waiting. Both sources offer their first beat in cycle 0, or already in
  // reset with in_reset, and an APB write of the release entry meets the release: its setup
  // phase is cycle 0, or with in_reset its access phase runs from reset across cycle 0. Either
  // way it completes in cycle 1, and the entry, its figures and the rest of the table are read
  // back afterwards.
  task automatic release_with_traffic(input int e);
    bit held = epochs[e].release_kind == "held";
    bit in_reset = epochs[e].release_kind == "in_reset" || held;
    logic [31:0] unused_data;
    logic error;
    int ready_in_reset;
    int waits;
    int expected_waits = in_reset ? FirstAcceptCycle : 0;
    for (int j = epochs[e].first_job; j < epochs[e].first_job + epochs[e].jobs; j++)
      if (jobs[j].cfg_index == release_entry || jobs[j].sync)
        $fatal(1, "lsd_tb: job %0d of a released epoch uses entry %0d or sync", j, release_entry);
    fork
      begin
        repeat (2) begin
          @(posedge clk);
          check_reset_outputs();
        end
        rst_n <= 1'b1;
        llr_sink.ready_in_reset = 0;
        @(posedge clk);
        check_cycle0_outputs();
      end
      begin
        if (held) begin
          wait (held_access_done);
          error = held_access_error;
          ready_in_reset = held_ready_in_reset;
          waits = held_waits;
        end else begin
          apb.access_across_reset(RegCfgBase + 12'(16 * release_entry), 1'b1, release_word,
                                  in_reset, unused_data, error, ready_in_reset, waits);
        end
        if (ready_in_reset != 0) fail($sformatf("pready high in %0d reset cycles", ready_in_reset));
        if (error !== 1'b0 || waits != expected_waits)
          fail($sformatf(
               "APB write at the release (%s) gave pslverr=%b with %0d waits, expected %0d",
               epochs[e].release_kind,
               error,
               waits,
               expected_waits
               ));
        expect_register(RegId, 32'hFFFF_FFFF, IdValue, "ID after reset");
        for (int i = 0; i < TableEntries; i++) begin
          live_table[i] = (i == release_entry) ? release_word : CfgReset;
          check_entry(i, live_table[i], $sformatf("entry %0d after the release", i));
        end
      end
    join
  endtask

  task automatic run_epoch(input int e);
    bit after_reset = epochs[e].release_kind != "none";
    epoch_over = 0;
    epochs[e].chan_base = chan_source.accepted();
    epochs[e].vec_base = vec_source.accepted();
    epochs[e].llr_base = llr_sink.received();
    epochs[e].parity_known = !llr_sink.stalled;
    epochs[e].stall_base = llr_sink.stall_cycle.size();
    epochs[e].ready_segment = (e == 0) ? 0 : epochs[e-1].ready_segment + int'(after_reset);
    epochs[e].start_cycle = (e == 0 || after_reset) ? 0 : longint'(cycle);
    if (e > 0 && !after_reset) write_entries(e);
    if (epochs[e].finish == "flush") llr_sink.stop_after = epochs[e].llr_base + epochs[e].take;
    $display("lsd_tb: epoch %0d starts in cycle %0d, ends with %s", e, cycle, epochs[e].finish);

    chan_source.offer_in_reset = (epochs[e].release_kind == "in_reset"
        || epochs[e].release_kind == "held");
    vec_source.offer_in_reset = (epochs[e].release_kind == "in_reset"
        || epochs[e].release_kind == "held");
    fork
      chan_source.send_range(epochs[e].first_chan, epochs[e].chan_beats);
      drive_vectors(e);
      collect_llr(e);
      if (after_reset) release_with_traffic(e);
      if (epochs[e].finish == "flush") flush_epoch(e);
      if (epochs[e].finish == "reset") reset_epoch(e);
    join

    if (after_reset && chan_source.handshake_cycle[epochs[e].chan_base] != 64'(FirstAcceptCycle))
      fail($sformatf(
           "the first channel beat after reset was taken in cycle %0d, not %0d",
           chan_source.handshake_cycle[epochs[e].chan_base],
           FirstAcceptCycle
           ));
    if (epochs[e].finish == "none") begin
      if (chan_source.aborted || vec_source.aborted) fail($sformatf("epoch %0d stopped early", e));
      repeat (4 * max_latency + 256) @(posedge clk);
      while (llr_checked < llr_sink.received()) begin
        check_beat(llr_checked, e);
        llr_checked++;
      end
      if (llr_sink.received() - epochs[e].llr_base != epochs[e].vectors)
        fail($sformatf(
             "epoch %0d expected %0d LLR beats got %0d",
             e,
             epochs[e].vectors,
             llr_sink.received() - epochs[e].llr_base
             ));
    end
    check_acceptance(e);
  endtask

  // Test sequence
  int max_latency = 0;

  initial begin : main
    automatic string ready_mode = "high";
    automatic string summary = "";

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "lsd_tb: +case=<dir> is required");
    case_name = case_dir;
    for (int i = case_dir.len() - 1; i >= 0; i--) begin
      if (case_dir.getc(i) == "/" && i < case_dir.len() - 1) begin
        case_name = case_dir.substr(i + 1, case_dir.len() - 1);
        break;
      end
    end
    test_name = case_name;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tready=%s", ready_mode));
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("rate=%d", required_rate));
    void'($value$plusargs("flush_pulse=%s", flush_pulse));
    if (flush_pulse != "" && flush_pulse != "frozen" && flush_pulse != "window")
      $fatal(1, "lsd_tb: +flush_pulse must be frozen or window");
`ifdef LSD_NETLIST
    if (flush_pulse != "")
      $fatal(1, "lsd_tb: +flush_pulse reads the advance tree, which a netlist lacks");
`endif
    void'($value$plusargs("trace=%s", trace_path));
    if (ready_mode == "random") random_ready = 1;
    else if (ready_mode != "high") $fatal(1, "lsd_tb: +tready must be high or random");
    if (gap_percent < 0 || gap_percent > 90) $fatal(1, "lsd_tb: +gaps must be 0 to 90");

    read_apb({case_dir, "/apb.txt"});
    chan_source.load({case_dir, "/chan.txt"});
    vec_source.load({case_dir, "/vec.txt"});
    read_expected({case_dir, "/llr.txt"});
    read_meta({case_dir, "/meta.json"});
    read_figures();
    read_epochs();
    derive_jobs();
    check_case();
    foreach (jobs[j]) if (jobs[j].l > max_latency) max_latency = jobs[j].l;
    // Under random tready the model checks the handshakes of a reset epoch all the same, but a
    // flush needs the sink to stop
    foreach (epochs[e])
      if ((epochs.size() > 1 && gap_percent > 0) || (epochs[e].finish == "flush" && random_ready))
        $fatal(1, "lsd_tb: flush cases run with tready high and multi-epoch cases without gaps");
    $display(
        "lsd_tb: case %s, %0d register writes, %0d jobs in %0d epochs, %0d channel beats, %0d vectors",
        case_name, apb_address.size(), jobs.size(), epochs.size(), chan_source.beats(),
        vec_source.beats());

    chan_source.set_gaps(gap_percent, seed);
    vec_source.set_gaps(gap_percent, seed + 1);
    llr_sink.set_ready(random_ready, 50, seed + 2);

    reset_design(epochs[0].release_kind != "none");
    if (epochs[0].release_kind == "none") configure();
    else irq_must_be_low = 1;
    for (int e = 0; e < epochs.size(); e++) run_epoch(e);
    write_trace();

    check_model_counts();
    check_final_registers();
    if (apb.wait_cycles != 0)
      fail($sformatf(
           "%0d APB wait states, every access must complete in two cycles", apb.wait_cycles));
    if (required_rate > 0 && measured_rate == 0.0)
      fail("no throughput was measured, the case needs 64 or more vectors in an epoch");

    foreach (latency_count[entry]) begin
      automatic job_t  cfg = figures(entry, latency_word[entry]);
      automatic string figures_text = $sformatf("P=%0d II=%0d L=%0d", cfg.p, cfg.ii, cfg.l);
      summary = {
        summary,
        $sformatf(
            " cfg%0d=%08h(%s) %0d..%0d over %0d",
            entry,
            cfg.word,
            figures_text,
            latency_min[entry],
            latency_max[entry],
            latency_count[entry]
        )
      };
    end
    dut.u_tb_reset_checker.report();
    failures += dut.u_tb_reset_checker.errors;
    $display("lsd_tb: %s test=%s case=%s seed=%0d tready=%s gaps=%0d%%",
             (failures == 0) ? "PASS" : "FAIL", test_name, case_name, seed, ready_mode,
             gap_percent);
    $display("lsd_tb: %s, cycles %0d", progress(), cycle);
    $display("lsd_tb: %0d acceptances checked, %0d of them against the model's cycle",
             vectors_accepted, exact_accepts);
    $display("lsd_tb: failures %0d (content %0d, latency %0d, other %0d)", failures,
             content_failures, latency_failures, failures - content_failures - latency_failures);
    $display("lsd_tb: measured latency per configuration:%s", summary);
    if (failures != 0) $fatal(1, "lsd_tb: %0d failures", failures);
    $finish;
  end

endmodule

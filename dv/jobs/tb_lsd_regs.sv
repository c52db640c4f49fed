// Register file unit test
`timescale 1ns / 1ps

module tb_lsd_regs
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 8,
    parameter int unsigned STORE_DEPTH = 1024
);

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam realtime SETTLE = 0.3ns;
  localparam int unsigned NUM_ERR = 5;
  localparam int unsigned COUNT_MAX = 16'hFFFF;

  // Register map and reset values from the interface document
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_PARAMS = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_BANK0_JOB = 12'h010;
  localparam logic [11:0] ADDR_BANK1_JOB = 12'h014;
  localparam logic [11:0] ADDR_CHAN_JOBS = 12'h018;
  localparam logic [11:0] ADDR_VEC_JOBS = 12'h01C;
  localparam logic [11:0] ADDR_VEC_COUNT = 12'h020;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h024;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] ADDR_ERR_SHORT = 12'h030;
  localparam logic [11:0] ADDR_ERR_APB = 12'h040;
  localparam logic [11:0] ADDR_CFG0 = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4C534431;
  localparam logic [31:0] CFG_RESET_WORD = 32'h7F00_4011;
  localparam logic [31:0] CFG_FIELDS = 32'h7F0F_F377;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // APB
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  lsd_apb_bfm #(
      .SETTLE(SETTLE)
  ) u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Unit inputs and outputs
  lsd_cfg_t [NUM_CFG-1:0] cfg_table;
  logic flush;
  lsd_bank_state_e [1:0] bank_state;
  logic [1:0][15:0] bank_job;
  logic busy;
  logic flushed;
  logic chan_job_done;
  logic vec_job_done;
  logic beat_taken;
  logic err_short;
  logic err_index;
  logic err_dup;
  logic err_unloaded;
  logic irq;

  lsd_regs #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .cfg_table    (cfg_table),
      .flush        (flush),
      .bank_state   (bank_state),
      .bank_job     (bank_job),
      .busy         (busy),
      .flushed      (flushed),
      .chan_job_done(chan_job_done),
      .vec_job_done (vec_job_done),
      .beat_taken   (beat_taken),
      .err_short    (err_short),
      .err_index    (err_index),
      .err_dup      (err_dup),
      .err_unloaded (err_unloaded),
      .irq          (irq)
  );

  // Testbench model of the register state
  logic [31:0] model_cfg[NUM_CFG];
  logic model_flush;
  logic [1:0] model_irq_status;
  logic [1:0] model_irq_enable;
  int unsigned model_err[NUM_ERR];
  logic [31:0] model_chan_jobs;
  logic [31:0] model_vec_jobs;
  logic [31:0] model_vec_count;

  // Expected P, II and L from the Python reference, keyed by {nt, modulation, k}
  int unsigned timing_p[int unsigned];
  int unsigned timing_ii[int unsigned];
  int unsigned timing_l[int unsigned];

  int unsigned failures = 0;
  int unsigned checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL %0t: %s", $realtime, message);
    end
  endtask

  function automatic int unsigned timing_key(input int unsigned nt, input int unsigned modulation,
                                             input int unsigned k);
    return (nt << 8) | (modulation << 4) | k;
  endfunction

  task automatic load_timing(input string path);
    int file;
    int unsigned nt, modulation, k, p, ii, latency;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%d %d %d %d %d %d", nt, modulation, k, p, ii, latency
    ) == 6) begin
      timing_p[timing_key(nt, modulation, k)]  = p;
      timing_ii[timing_key(nt, modulation, k)] = ii;
      timing_l[timing_key(nt, modulation, k)]  = latency;
    end
    $fclose(file);
    if (timing_p.num() != 144) $fatal(1, "timing table has %0d rows", timing_p.num());
  endtask

  // Model helpers
  function automatic bit word_legal(input logic [31:0] word);
    int unsigned nt, nr, k;
    nt = word[2:0];
    nr = word[6:4];
    k  = word[15:12];
    return nt >= 1 && nt <= 4 && nr >= nt && nr <= 4 && k >= 4 && k <= 12;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic void model_reset();
    foreach (model_cfg[entry]) model_cfg[entry] = CFG_RESET_WORD;
    model_flush = 1'b0;
    model_irq_status = '0;
    model_irq_enable = '0;
    foreach (model_err[counter]) model_err[counter] = 0;
    model_chan_jobs = '0;
    model_vec_jobs  = '0;
    model_vec_count = '0;
  endfunction

  function automatic void model_error(input int unsigned counter);
    if (model_err[counter] < COUNT_MAX) model_err[counter]++;
    model_irq_status[1] = 1'b1;
  endfunction

  function automatic bit is_read_only(input logic [11:0] word_addr);
    if (word_addr >= 12'h100 && word_addr <= 12'h1FC) return word_addr[3:2] != 2'd0;
    return word_addr inside {ADDR_ID, ADDR_PARAMS, ADDR_STATUS, ADDR_BANK0_JOB, ADDR_BANK1_JOB,
                             ADDR_CHAN_JOBS, ADDR_VEC_JOBS, ADDR_VEC_COUNT};
  endfunction

  function automatic bit is_mapped(input logic [11:0] word_addr);
    if (word_addr >= 12'h100 && word_addr <= 12'h1FC) return 1'b1;
    if (word_addr >= ADDR_ERR_SHORT && word_addr <= ADDR_ERR_APB) return 1'b1;
    return word_addr <= ADDR_IRQ_ENABLE;
  endfunction

  // Expected read data, or an error for an unmapped address
  function automatic logic [31:0] expected_read(input logic [11:0] addr, output bit error);
    logic [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    error = !is_mapped(word_addr);
    if (error) return '0;
    if (word_addr >= 12'h100) begin
      logic [31:0] word;
      int unsigned key;
      word = model_cfg[word_addr[7:4]];
      key  = timing_key(word[2:0], word[9:8], word[15:12]);
      case (word_addr[3:2])
        2'd0: return word;
        2'd1: return timing_p[key];
        2'd2: return timing_ii[key];
        default: return timing_l[key];
      endcase
    end
    if (word_addr >= ADDR_ERR_SHORT) return model_err[(word_addr-ADDR_ERR_SHORT)>>2];
    case (word_addr)
      ADDR_ID: return ID_VALUE;
      ADDR_PARAMS: return {8'd0, 8'd16, 8'($clog2(STORE_DEPTH)), 8'(NUM_CORES)};
      ADDR_CTRL: return {31'd0, model_flush};
      ADDR_STATUS:
      return {26'd0, flushed && model_flush, busy, 2'(bank_state[1]), 2'(bank_state[0])};
      ADDR_BANK0_JOB: return {16'd0, bank_job[0]};
      ADDR_BANK1_JOB: return {16'd0, bank_job[1]};
      ADDR_CHAN_JOBS: return model_chan_jobs;
      ADDR_VEC_JOBS: return model_vec_jobs;
      ADDR_VEC_COUNT: return model_vec_count;
      ADDR_IRQ_STATUS: return {30'd0, model_irq_status};
      default: return {30'd0, model_irq_enable};
    endcase
  endfunction

  // Applies a write to the model and returns the expected PSLVERR
  function automatic bit model_write(input logic [11:0] addr, input logic [31:0] data,
                                     input logic [3:0] strobe);
    logic [11:0] word_addr;
    logic [31:0] mask;
    word_addr = {addr[11:2], 2'b00};
    mask = strobe_mask(strobe);
    if (!is_mapped(word_addr) || is_read_only(word_addr)) begin
      model_error(4);
      return 1'b1;
    end
    if (word_addr >= 12'h100) begin
      logic [31:0] merged;
      merged = ((model_cfg[word_addr[7:4]] & ~mask) | (data & mask)) & CFG_FIELDS;
      if (!word_legal(merged)) begin
        model_error(4);
        return 1'b1;
      end
      model_cfg[word_addr[7:4]] = merged;
    end else if (word_addr >= ADDR_ERR_SHORT) begin
      model_err[(word_addr-ADDR_ERR_SHORT)>>2] = 0;
    end else if (word_addr == ADDR_CTRL) begin
      if (strobe[0]) model_flush = data[0];
    end else if (word_addr == ADDR_IRQ_STATUS) begin
      if (strobe[0]) model_irq_status &= ~data[1:0];
    end else if (word_addr == ADDR_IRQ_ENABLE) begin
      if (strobe[0]) model_irq_enable = data[1:0];
    end
    return 1'b0;
  endfunction

  // Checked accesses
  task automatic check_outputs();
    for (int entry = 0; entry < NUM_CFG; entry++) begin
      logic [31:0] word;
      word = model_cfg[entry];
      check(
          cfg_table[entry].nt == word[2:0] && cfg_table[entry].nr == word[6:4] &&
                cfg_table[entry].modulation == word[9:8] && cfg_table[entry].k == word[15:12] &&
                cfg_table[entry].llr_shift == word[19:16] && cfg_table[entry].llr_clip == word[30:24],
          $sformatf("cfg_table[%0d] differs from %h", entry, word));
    end
    check(flush == model_flush, "flush output");
  endtask

  task automatic check_read(input logic [11:0] addr);
    logic [31:0] data;
    logic error;
    logic [31:0] expected;
    bit expected_error;
    expected = expected_read(addr, expected_error);
    u_apb.read(addr, data, error);
    check(error == expected_error, $sformatf("read %h pslverr %0d", addr, error));
    check(data == expected, $sformatf("read %h gave %h, expected %h", addr, data, expected));
    check(u_apb.wait_cycles == 0, $sformatf("read %h took wait states", addr));
    if (expected_error) model_error(4);
  endtask

  task automatic check_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe);
    logic error;
    bit   expected_error;
    expected_error = model_write(addr, data, strobe);
    u_apb.write(addr, data, strobe, error);
    check(error == expected_error, $sformatf(
          "write %h data %h strobe %b pslverr %0d", addr, data, strobe, error));
    check(u_apb.wait_cycles == 0, $sformatf("write %h took wait states", addr));
    check_outputs();
  endtask

  task automatic check_all_registers();
    for (logic [11:0] addr = 0; addr <= 12'h044; addr += 4) check_read(addr);
    for (int entry = 0; entry < NUM_CFG; entry++) begin
      for (int word = 0; word < 4; word++) check_read(12'(ADDR_CFG0 + 16 * entry + 4 * word));
    end
  endtask

  // Event pulses, one cycle each, driven from a falling edge
  typedef struct packed {
    logic chan_job_done;
    logic vec_job_done;
    logic beat_taken;
    logic err_short;
    logic err_index;
    logic err_dup;
    logic err_unloaded;
  } events_t;

  task automatic drive_events(input events_t events);
    chan_job_done = events.chan_job_done;
    vec_job_done  = events.vec_job_done;
    beat_taken    = events.beat_taken;
    err_short     = events.err_short;
    err_index     = events.err_index;
    err_dup       = events.err_dup;
    err_unloaded  = events.err_unloaded;
  endtask

  function automatic void model_events(input events_t events);
    if (events.chan_job_done) model_chan_jobs++;
    if (events.vec_job_done) begin
      model_vec_jobs++;
      model_irq_status[0] = 1'b1;
    end
    if (events.beat_taken) model_vec_count++;
    if (events.err_short) model_error(0);
    if (events.err_index) model_error(1);
    if (events.err_dup) model_error(2);
    if (events.err_unloaded) model_error(3);
  endfunction

  task automatic pulse_events(input events_t events, input int unsigned cycles);
    repeat (cycles) begin
      drive_events(events);
      model_events(events);
      @(negedge clk);
    end
    drive_events('0);
  endtask

  // Reset and the first cycle after it
  task automatic test_reset();
    logic [31:0] data;
    logic error;

    // A read held in reset completes in the first cycle after the release
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fork
      u_apb.read(ADDR_ID, data, error);
      begin
        repeat (4) begin
          @(negedge clk);
          #(SETTLE);
          check(!pready, "pready high in reset");
          check(!irq, "irq high in reset");
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    // Four wait cycles in reset and one in the first cycle after the release
    check(data == ID_VALUE && !error, "read held in reset");
    check(u_apb.wait_cycles == 5, $sformatf(
          "read held in reset waited %0d cycles", u_apb.wait_cycles));

    // A write held in reset takes effect after the release
    rst_n = 1'b0;
    model_reset();
    void'(model_write(ADDR_IRQ_ENABLE, 32'h3, 4'b0001));
    repeat (2) @(negedge clk);
    fork
      u_apb.write(ADDR_IRQ_ENABLE, 32'h3, 4'b0001, error);
      begin
        repeat (3) begin
          @(negedge clk);
          #(SETTLE);
          check(!pready, "pready high in reset");
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(!error, "write held in reset refused");
    check(u_apb.wait_cycles == 4, $sformatf(
          "write held in reset waited %0d cycles", u_apb.wait_cycles));
    check_read(ADDR_IRQ_ENABLE);

    // Setup phase in the first cycle after the release
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_read(ADDR_PARAMS);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check_write(ADDR_CFG0 + 12'h30, 32'h0512_3344, 4'b1111);
    check_read(ADDR_CFG0 + 12'h30);
  endtask

  // Read and write of the writable registers
  task automatic test_read_write();
    check_write(ADDR_CTRL, 32'h1, 4'b0001);
    check_read(ADDR_CTRL);
    check_write(ADDR_CTRL, 32'h0, 4'b0010);
    check_read(ADDR_CTRL);
    check_write(ADDR_CTRL, 32'hFFFF_FFFE, 4'b1111);
    check_read(ADDR_CTRL);
    check_write(ADDR_IRQ_ENABLE, 32'h2, 4'b1111);
    check_read(ADDR_IRQ_ENABLE);
    check_write(ADDR_IRQ_ENABLE, 32'h1, 4'b1110);
    check_read(ADDR_IRQ_ENABLE);
    check_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFC, 4'b1111);
    check_read(ADDR_IRQ_ENABLE);

    // Address bits 1:0 select nothing
    check_read(ADDR_ID | 12'h1);
    check_read(ADDR_ID | 12'h2);
    check_read(ADDR_ID | 12'h3);
    check_write(ADDR_IRQ_ENABLE | 12'h3, 32'h3, 4'b0001);
    check_read(ADDR_IRQ_ENABLE | 12'h1);

    // Random configuration writes, legal and not, with random strobes
    for (int step = 0; step < 3000; step++) begin
      logic [31:0] data;
      logic [11:0] addr;
      data = $urandom;
      if ($urandom_range(0, 3) != 0) begin
        data[2:0]   = 3'($urandom_range(1, 4));
        data[6:4]   = 3'($urandom_range(data[2:0], 4));
        data[15:12] = 4'($urandom_range(4, 12));
      end
      addr = 12'(ADDR_CFG0 + 16 * $urandom_range(0, 15));
      check_write(addr, data, 4'($urandom));
      if (step % 3 == 0) check_read(addr);
    end
    for (int entry = 0; entry < NUM_CFG; entry++) check_read(12'(ADDR_CFG0 + 16 * entry));
  endtask

  // PSLVERR cases
  task automatic test_errors();
    logic [11:0] unmapped [$];
    logic [11:0] read_only[$];

    unmapped = {12'h02C, 12'h044, 12'h048, 12'h080, 12'h0FC, 12'h200, 12'h204, 12'h7F0, 12'hFFC};
    for (int step = 0; step < 40; step++) begin
      logic [11:0] addr;
      do addr = 12'($urandom); while (is_mapped({addr[11:2], 2'b00}));
      unmapped.push_back(addr);
    end
    foreach (unmapped[index]) begin
      check_read(unmapped[index]);
      check_write(unmapped[index], $urandom, 4'b1111);
      check_write(unmapped[index], $urandom, 4'b0000);
    end

    read_only = {
      ADDR_ID,
      ADDR_PARAMS,
      ADDR_STATUS,
      ADDR_BANK0_JOB,
      ADDR_BANK1_JOB,
      ADDR_CHAN_JOBS,
      ADDR_VEC_JOBS,
      ADDR_VEC_COUNT
    };
    for (int entry = 0; entry < NUM_CFG; entry++) begin
      for (int word = 1; word < 4; word++)
      read_only.push_back(12'(ADDR_CFG0 + 16 * entry + 4 * word));
    end
    foreach (read_only[index]) begin
      check_write(read_only[index], $urandom, 4'($urandom));
      check_read(read_only[index]);
    end

    // Every illegal field value, on a legal base entry
    check_write(ADDR_CFG0 + 12'h50, 32'h2A03_8022, 4'b1111);
    for (int nt = 0; nt < 8; nt++) begin
      if (nt >= 1 && nt <= 4) continue;
      check_write(ADDR_CFG0 + 12'h50, 32'h0000_0040 | nt, 4'b0001);
    end
    for (int nt = 1; nt <= 4; nt++) begin
      for (int nr = 0; nr < 8; nr++) begin
        logic [31:0] data;
        data = 32'h0000_C000 | (nr << 4) | nt;
        check_write(ADDR_CFG0 + 12'h50, data, 4'b0011);
        check_read(ADDR_CFG0 + 12'h50);
      end
    end
    for (int k = 0; k < 16; k++) begin
      check_write(ADDR_CFG0 + 12'h50, 32'h0000_0300 | (k << 12), 4'b0010);
      check_read(ADDR_CFG0 + 12'h50);
    end
    // A strobe that keeps an illegal byte out is legal
    check_write(ADDR_CFG0 + 12'h50, 32'h0000_F007, 4'b1100);
    check_read(ADDR_CFG0 + 12'h50);
    check_read(ADDR_ERR_APB);
  endtask

  // P, II and L of every legal (Nt, modulation, K)
  task automatic test_timing();
    int unsigned step = 0;
    for (int nt = 1; nt <= 4; nt++) begin
      for (int modulation = 0; modulation < 4; modulation++) begin
        for (int k = 4; k <= 12; k++) begin
          logic [11:0] base;
          logic [31:0] data;
          base = 12'(ADDR_CFG0 + 16 * (step % NUM_CFG));
          data = $urandom & 32'h7F0F_0000;
          data |= (k << 12) | (modulation << 8) | ($urandom_range(nt, 4) << 4) | nt;
          check_write(base, data, 4'b1111);
          check_read(base + 12'h4);
          check_read(base + 12'h8);
          check_read(base + 12'hC);
          step++;
        end
      end
    end
  endtask

  // Error counters: counting, saturation, clearing, and a clear against an event
  task automatic test_counters();
    events_t all_errors;
    all_errors = '{
        err_short: 1'b1,
        err_index: 1'b1,
        err_dup: 1'b1,
        err_unloaded: 1'b1,
        default: 1'b0
    };

    pulse_events('{err_short: 1'b1, default: 1'b0}, 3);
    pulse_events('{err_index: 1'b1, default: 1'b0}, 5);
    pulse_events('{err_dup: 1'b1, default: 1'b0}, 7);
    pulse_events('{err_unloaded: 1'b1, default: 1'b0}, 11);
    for (int counter = 0; counter < NUM_ERR; counter++)
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));

    // Reads do not clear
    for (int counter = 0; counter < NUM_ERR; counter++)
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));

    pulse_events(all_errors, COUNT_MAX + 5);
    for (int counter = 0; counter < 4; counter++) check_read(12'(ADDR_ERR_SHORT + 4 * counter));

    // Refused accesses up to saturation
    for (int step = 0; step < COUNT_MAX + 3; step++) check_read(12'h044);
    check_read(ADDR_ERR_APB);

    // Any write clears, also with no strobe
    for (int counter = 0; counter < NUM_ERR; counter++) begin
      check_write(12'(ADDR_ERR_SHORT + 4 * counter), $urandom, 4'($urandom));
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));
    end
    pulse_events(all_errors, 2);
    check_write(ADDR_ERR_SHORT + 12'h4, 32'h0, 4'b0000);
    for (int counter = 0; counter < NUM_ERR; counter++)
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));

    // Event in the cycle of the clearing write: the write wins
    for (int counter = 0; counter < 4; counter++) begin
      events_t one;
      logic error;
      one = events_t'(1 << (3 - counter));
      pulse_events(one, 4);
      void'(model_write(12'(ADDR_ERR_SHORT + 4 * counter), 0, 4'b1111));
      fork
        u_apb.write(12'(ADDR_ERR_SHORT + 4 * counter), 32'h0, 4'b1111, error);
        begin
          @(negedge clk);
          drive_events(one);
          model_irq_status[1] = 1'b1;
          @(negedge clk);
          drive_events('0);
        end
      join
      check(!error, "clearing write refused");
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));

      // Event in the cycle after the write counts
      fork
        u_apb.write(12'(ADDR_ERR_SHORT + 4 * counter), 32'h0, 4'b1111, error);
        begin
          @(negedge clk);
          @(negedge clk);
          drive_events(one);
          @(negedge clk);
          drive_events('0);
        end
      join
      model_err[counter] = 0;
      model_error(counter);
      check_read(12'(ADDR_ERR_SHORT + 4 * counter));
    end
  endtask

  // Job and beat counters, kept across a flush
  task automatic test_job_counters();
    for (int step = 0; step < 500; step++) begin
      events_t events;
      events = '0;
      events.chan_job_done = 1'($urandom);
      events.vec_job_done = 1'($urandom);
      events.beat_taken = 1'($urandom);
      pulse_events(events, 1);
    end
    check_read(ADDR_CHAN_JOBS);
    check_read(ADDR_VEC_JOBS);
    check_read(ADDR_VEC_COUNT);
    check_write(ADDR_CTRL, 32'h1, 4'b0001);
    pulse_events('{beat_taken: 1'b1, chan_job_done: 1'b1, default: 1'b0}, 9);
    check_all_registers();
    check_write(ADDR_CTRL, 32'h0, 4'b0001);
  endtask

  // IRQ_STATUS, IRQ_ENABLE and irq
  task automatic test_irq();
    logic error;

    check_write(ADDR_IRQ_STATUS, 32'h3, 4'b0001);
    check_write(ADDR_IRQ_ENABLE, 32'h0, 4'b0001);
    check_read(ADDR_IRQ_STATUS);

    // Status without enable leaves irq low
    pulse_events('{vec_job_done: 1'b1, default: 1'b0}, 1);
    repeat (2) @(negedge clk);
    #(SETTLE);
    check(!irq, "irq without enable");
    check_read(ADDR_IRQ_STATUS);

    // Enable raises irq one cycle after the write
    check_write(ADDR_IRQ_ENABLE, 32'h1, 4'b0001);
    #(SETTLE);
    check(!irq, "irq before the enable was seen");
    @(negedge clk);
    #(SETTLE);
    check(irq, "irq after enable");

    // A write without strobe clears nothing
    check_write(ADDR_IRQ_STATUS, 32'h3, 4'b1110);
    check_read(ADDR_IRQ_STATUS);
    @(negedge clk);
    #(SETTLE);
    check(irq, "irq after a write without strobe");

    // Write one to clear
    check_write(ADDR_IRQ_STATUS, 32'h1, 4'b0001);
    check_read(ADDR_IRQ_STATUS);
    #(SETTLE);
    check(!irq, "irq after clear");

    // irq one cycle after the status bit is set
    check_write(ADDR_IRQ_ENABLE, 32'h3, 4'b0001);
    drive_events('{err_dup: 1'b1, default: 1'b0});
    model_events('{err_dup: 1'b1, default: 1'b0});
    @(negedge clk);
    drive_events('0);
    #(SETTLE);
    check(u_regs.irq_status_q == 2'b10, "ERROR bit one cycle after the event");
    check(!irq, "irq in the cycle the bit is set");
    @(negedge clk);
    #(SETTLE);
    check(irq, "irq one cycle after the bit is set");
    check_read(ADDR_IRQ_STATUS);

    // Event in the cycle of the write-one-to-clear: the event wins
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      events_t event_pulse;
      event_pulse = '0;
      if (bit_index == 0) event_pulse.vec_job_done = 1'b1;
      else event_pulse.err_index = 1'b1;
      pulse_events(event_pulse, 1);
      fork
        u_apb.write(ADDR_IRQ_STATUS, 32'h3, 4'b0001, error);
        begin
          @(negedge clk);
          drive_events(event_pulse);
          @(negedge clk);
          drive_events('0);
        end
      join
      check(!error, "write one to clear refused");
      model_irq_status = '0;
      model_events(event_pulse);
      check_read(ADDR_IRQ_STATUS);
      @(negedge clk);
      #(SETTLE);
      check(irq, "irq after the event beat the clear");
      check_write(ADDR_IRQ_STATUS, 32'h3, 4'b0001);
      check_read(ADDR_IRQ_STATUS);
      @(negedge clk);
      #(SETTLE);
      check(!irq, "irq after the clear");
    end

    // A refused access sets ERROR
    check_read(12'h02C);
    check_read(ADDR_IRQ_STATUS);
    check_write(ADDR_IRQ_STATUS, 32'h3, 4'b0001);
    check_write(ADDR_IRQ_ENABLE, 32'h0, 4'b0001);
  endtask

  // STATUS and the bank registers follow their inputs
  task automatic test_status();
    for (int step = 0; step < 64; step++) begin
      bank_state[0] = lsd_bank_state_e'($urandom_range(0, 3));
      bank_state[1] = lsd_bank_state_e'($urandom_range(0, 3));
      bank_job = $urandom;
      busy = 1'($urandom);
      flushed = 1'($urandom);
      if (step % 8 == 0) check_write(ADDR_CTRL, 32'($urandom_range(0, 1)), 4'b0001);
      check_read(ADDR_STATUS);
      check_read(ADDR_BANK0_JOB);
      check_read(ADDR_BANK1_JOB);
    end
    check_write(ADDR_CTRL, 32'h0, 4'b0001);
    bank_state = {BANK_FREE, BANK_FREE};
    bank_job = '0;
    busy = 1'b0;
    flushed = 1'b0;
  endtask

  initial begin
    string timing_path;
    if (!$value$plusargs("timing=%s", timing_path)) $fatal(1, "+timing=<file> missing");
    load_timing(timing_path);

    bank_state = {BANK_FREE, BANK_FREE};
    bank_job = '0;
    busy = 1'b0;
    flushed = 1'b0;
    drive_events('0);
    model_reset();

    @(negedge clk);
    test_reset();
    check_all_registers();
    test_read_write();
    test_errors();
    test_timing();
    test_counters();
    test_job_counters();
    test_irq();
    test_status();
    check_all_registers();

    $display("%0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $fatal(1, "register test failed");
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(5ms);
    $fatal(1, "timeout");
  end

endmodule

bind tb_lsd_regs lsd_jobs_checker #(
    .CHECK_STREAM(1'b0),
    .CHECK_BANKS (1'b0)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .flush             (flush),
    .cfg_table         (cfg_table),
    .err_count         (u_regs.err_count_q),
    .s_axis_chan_tvalid(1'b0),
    .s_axis_chan_tready(1'b0),
    .s_axis_chan_tdata ('0),
    .s_axis_chan_tuser ('0),
    .s_axis_chan_tlast (1'b0),
    .chan_bank_free    (1'b0),
    .chan_bank         (1'b0),
    .chan_job_start    (1'b0),
    .chan_job_end      (1'b0),
    .qr_in_valid       (1'b0),
    .qr_in_ready       (1'b0),
    .qr_in             ('0),
    .qr_done_valid     (1'b0),
    .qr_done_bank      (1'b0),
    .vec_accept        (1'b0),
    .vec_last          (1'b0),
    .vec_bank_ok       (1'b0),
    .vec_bank          (1'b0),
    .vec_bank_release  (1'b0),
    .vec_release_bank  (1'b0),
    .bank_state        ({BANK_FREE, BANK_FREE}),
    .bank_job          ('0)
);

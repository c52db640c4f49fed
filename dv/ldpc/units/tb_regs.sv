// Register file unit test: random APB accesses of every kind against a register model, with
// random events in the same cycles, the job table read port, FLUSH, irq and resets
`timescale 1ns / 1ps

module tb_regs #(
    parameter int unsigned NUM_CORES  = 2,
    parameter int          NUM_CYCLES = 60000
);
  import lsd_ldpc_pkg::*;

  // Register map from the interface document
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ADDR_CONFIG = 12'h014;
  localparam logic [11:0] ADDR_COUNT_FIRST = 12'h020;
  localparam logic [11:0] ADDR_JOB_FIRST = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4C44_5043;
  localparam int JOB_WORDS = 8;
  localparam logic [31:0] JOB_WORD_MASK[JOB_WORDS] = '{
      32'h0000_01FF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0,
      32'h0,
      32'h0
  };

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // Unit ports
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
  logic [JOB_W-1:0] input_regs_job;
  job_entry_t regs_input_entry;
  logic input_regs_framing_error;
  logic input_regs_config_error;
  logic input_regs_open;
  logic input_regs_holding;
  logic dispatch_regs_busy;
  logic output_regs_codeword;
  logic output_regs_criterion_fail;
  logic output_regs_job_end;
  logic output_regs_sending;
  logic regs_flush;
  logic irq;

  lsd_ldpc_regs #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .paddr                     (paddr),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .input_regs_job            (input_regs_job),
      .regs_input_entry          (regs_input_entry),
      .input_regs_framing_error  (input_regs_framing_error),
      .input_regs_config_error   (input_regs_config_error),
      .input_regs_open           (input_regs_open),
      .input_regs_holding        (input_regs_holding),
      .dispatch_regs_busy        (dispatch_regs_busy),
      .output_regs_codeword      (output_regs_codeword),
      .output_regs_criterion_fail(output_regs_criterion_fail),
      .output_regs_job_end       (output_regs_job_end),
      .output_regs_sending       (output_regs_sending),
      .regs_flush                (regs_flush),
      .irq                       (irq)
  );

  // Register model
  logic [31:0] model_job[NUM_JOBS][JOB_WORDS];
  logic [3:0] model_irq_status;
  logic [3:0] model_irq_enable;
  logic [31:0] model_count[4];
  logic model_flush;

  // APB master state
  typedef enum {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  bus_state_e bus_state;

  // Reset release: cycle 0 is the first cycle whose closing edge samples rst_n high. pready is
  // low in it, so an access phase there waits a cycle, and one whose setup fell in reset is
  // refused because its address was never decoded.
  logic first_cycle;
  logic bus_wait;
  logic setup_in_reset;

  int errors;
  int cycle;
  int reads;
  int writes;
  int refused;
  int clear_collisions;
  int status_collisions;
  int flushes;
  int resets;
  int first_cycle_accesses;
  int first_cycle_waits;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    for (int job = 0; job < NUM_JOBS; job++) begin
      for (int word = 0; word < JOB_WORDS; word++) model_job[job][word] = '0;
      model_job[job][0] = 32'h0000_0080;
    end
    model_irq_status = '0;
    model_irq_enable = '0;
    for (int counter = 0; counter < 4; counter++) model_count[counter] = '0;
    model_flush = 1'b0;
  endtask

  // Decode of an address: mapped, and the value a read returns
  function automatic logic mapped(logic [11:0] address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (address <= ADDR_CONFIG) return 1'b1;
    if (address >= ADDR_COUNT_FIRST && address <= ADDR_COUNT_FIRST + 12) return 1'b1;
    if (address >= ADDR_JOB_FIRST && address < ADDR_JOB_FIRST + 32 * NUM_JOBS) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] read_value(logic [11:0] address);
    if (address >= ADDR_JOB_FIRST) begin
      return model_job[(address-ADDR_JOB_FIRST)/32][(address%32)/4];
    end
    if (address >= ADDR_COUNT_FIRST) return model_count[(address-ADDR_COUNT_FIRST)/4];
    case (address)
      ADDR_ID: return ID_VALUE;
      ADDR_STATUS:
      return {
        29'b0, output_regs_sending, input_regs_holding || dispatch_regs_busy, input_regs_open
      };
      ADDR_IRQ_STATUS: return {28'b0, model_irq_status};
      ADDR_IRQ_ENABLE: return {28'b0, model_irq_enable};
      ADDR_CONFIG: return NUM_CORES;
      default: return '0;
    endcase
  endfunction

  function automatic logic [11:0] random_address();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0, 1: return 12'($urandom_range(0, 15) * 4);
      2: return ADDR_IRQ_STATUS;
      3: return ADDR_COUNT_FIRST + 12'($urandom_range(0, 3) * 4);
      4, 5, 6: return ADDR_JOB_FIRST + 12'($urandom_range(0, 127) * 4);
      7: return 12'($urandom_range(0, 1023) * 4);
      8: return 12'($urandom);
      default: return ($urandom_range(0, 1) == 1) ? ADDR_CTRL : ADDR_IRQ_ENABLE;
    endcase
  endfunction

  // Entry as the read port gives it
  function automatic job_entry_t model_entry(int job);
    job_entry_t entry;
    entry.length = length_e'(model_job[job][0][1:0]);
    entry.rate = rate_e'(model_job[job][0][3:2]);
    entry.limit = model_job[job][0][7:4];
    entry.early_stop = model_job[job][0][8];
    entry.codewords = model_job[job][1][15:0];
    entry.shorten_base = model_job[job][2][15:0];
    entry.shorten_extra = model_job[job][2][31:16];
    entry.puncture_base = model_job[job][3][15:0];
    entry.puncture_extra = model_job[job][3][31:16];
    entry.repeat_base = model_job[job][4][15:0];
    entry.repeat_extra = model_job[job][4][31:16];
    return entry;
  endfunction

  task automatic drive_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    input_regs_job = '0;
    input_regs_framing_error = 1'b0;
    input_regs_config_error = 1'b0;
    input_regs_open = 1'b0;
    input_regs_holding = 1'b0;
    dispatch_regs_busy = 1'b0;
    output_regs_codeword = 1'b0;
    output_regs_criterion_fail = 1'b0;
    output_regs_job_end = 1'b0;
    output_regs_sending = 1'b0;
  endtask

  // One cycle: drive, sample after the inputs settle, step the model over the clock edge
  task automatic run_cycle(logic start_access);
    logic [3:0] irq_set;
    logic [3:0] irq_clear;
    logic [3:0] count_event;
    logic [3:0] count_clear;
    logic access;
    logic expect_error;
    int event_percent;

    // Bus, unchanged while an access phase waits
    if (bus_wait) begin
      bus_wait = 1'b0;
    end else if (bus_state == BUS_SETUP) begin
      penable   = 1'b1;
      bus_state = BUS_ACCESS;
    end else if (bus_state == BUS_ACCESS || start_access) begin
      if (start_access || $urandom_range(0, 2) == 0) begin
        paddr  = random_address();
        pwrite = $urandom_range(0, 1);
        pwdata = $urandom;
        if ($urandom_range(0, 2) == 0) pwdata[3:0] = 4'hF;
        pstrb = pwrite ? (($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF) : 4'h0;
        pprot = 3'($urandom);
        psel = 1'b1;
        penable = 1'b0;
        bus_state = BUS_SETUP;
      end else begin
        psel = 1'b0;
        penable = 1'b0;
        paddr = 12'($urandom);
        bus_state = BUS_IDLE;
      end
    end else if ($urandom_range(0, 2) == 0) begin
      paddr = random_address();
      pwrite = $urandom_range(0, 1);
      pwdata = $urandom;
      pstrb = pwrite ? (($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF) : 4'h0;
      psel = 1'b1;
      penable = 1'b0;
      bus_state = BUS_SETUP;
    end

    // Events, often together with an access
    event_percent = ((cycle / 3000) % 2 == 0) ? 10 : 60;
    input_regs_framing_error = ($urandom_range(0, 99) < event_percent);
    input_regs_config_error = ($urandom_range(0, 99) < event_percent);
    output_regs_codeword = ($urandom_range(0, 99) < event_percent);
    output_regs_criterion_fail = output_regs_codeword ?
        $urandom_range(0, 1) : ($urandom_range(0, 9) == 0);
    output_regs_job_end = ($urandom_range(0, 99) < event_percent);
    input_regs_open = $urandom_range(0, 1);
    input_regs_holding = $urandom_range(0, 1);
    dispatch_regs_busy = $urandom_range(0, 1);
    output_regs_sending = $urandom_range(0, 1);
    input_regs_job = JOB_W'($urandom);

    #0.3ns;

    // Outputs against the model
    if (pready !== !first_cycle) fail(first_cycle ? "pready in cycle 0" : "pready out of reset");
    if (regs_input_entry !== model_entry(input_regs_job)) fail("job table read port");
    if (irq !== |(model_irq_status & model_irq_enable)) fail("irq");
    if (regs_flush !== model_flush) fail("flush pulse");

    access = (bus_state == BUS_ACCESS) && !first_cycle;
    expect_error = !mapped(paddr) || (pwrite && pstrb != 4'hF) || setup_in_reset;
    if (bus_state == BUS_ACCESS && first_cycle) begin
      if (pslverr !== 1'b0) fail("pslverr in cycle 0");
      bus_wait = 1'b1;
      first_cycle_waits++;
    end else if (access) begin
      if (pslverr !== expect_error) fail($sformatf("pslverr at %03x", paddr));
      if (!pwrite && !expect_error && prdata !== read_value(paddr)) begin
        fail($sformatf("read %03x: %08x, model %08x", paddr, prdata, read_value(paddr)));
      end
      if (expect_error) refused++;
      else if (pwrite) writes++;
      else reads++;
      setup_in_reset = 1'b0;
    end else if (pslverr !== 1'b0) begin
      fail("pslverr outside an access");
    end

    // Step the model: events, then the write at the end of its access phase
    irq_set = {
      input_regs_config_error,
      input_regs_framing_error,
      output_regs_codeword && output_regs_criterion_fail,
      output_regs_job_end
    };
    count_event = {
      input_regs_config_error,
      input_regs_framing_error,
      output_regs_codeword && output_regs_criterion_fail,
      output_regs_codeword
    };
    irq_clear = '0;
    count_clear = '0;
    model_flush = 1'b0;
    if (access && pwrite && !expect_error) begin
      if (paddr >= ADDR_JOB_FIRST) begin
        model_job[(paddr-ADDR_JOB_FIRST)/32][(paddr%32)/4] = pwdata & JOB_WORD_MASK[(paddr%32)/4];
      end else if (paddr >= ADDR_COUNT_FIRST) begin
        count_clear[(paddr-ADDR_COUNT_FIRST)/4] = 1'b1;
        if (count_event[(paddr-ADDR_COUNT_FIRST)/4]) clear_collisions++;
      end else if (paddr == ADDR_IRQ_STATUS) begin
        irq_clear = pwdata[3:0];
        if ((irq_clear & irq_set) != '0) status_collisions++;
      end else if (paddr == ADDR_IRQ_ENABLE) begin
        model_irq_enable = pwdata[3:0];
      end else if (paddr == ADDR_CTRL) begin
        model_flush = pwdata[0];
        if (pwdata[0]) flushes++;
      end
    end
    model_irq_status = (model_irq_status & ~irq_clear) | irq_set;
    for (int counter = 0; counter < 4; counter++) begin
      model_count[counter] = count_clear[counter] ? 32'(count_event[counter]) :
          model_count[counter] + 32'(count_event[counter]);
    end
    first_cycle = 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    drive_idle();
    model_reset();
    bus_state = BUS_IDLE;
    bus_wait = 1'b0;
    setup_in_reset = 1'b0;

    // A falling edge, so the asynchronous reset acts whatever the initial values
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;

    // An access in reset is not answered
    psel  = 1'b1;
    paddr = ADDR_ID;
    @(negedge clk);
    penable = 1'b1;
    #0.3ns;
    if (pready !== 1'b0 || irq !== 1'b0 || regs_flush !== 1'b0) fail("outputs in reset");
    @(negedge clk);
    drive_idle();
    rst_n = 1'b1;
    first_cycle = 1'b1;

    for (cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      logic start_access;
      start_access = 1'b0;

      // Reset in mid-traffic, then an access whose setup phase falls in cycle 0, or every other
      // time one whose setup phase falls in reset and whose access phase falls in cycle 0
      if ((cycle % 7919) == 7918) begin
        drive_idle();
        bus_wait = 1'b0;
        setup_in_reset = 1'b0;
        #0.3ns rst_n = 1'b0;
        #0.1ns;
        if (pready !== 1'b0 || irq !== 1'b0 || regs_flush !== 1'b0) fail("outputs in reset");
        @(negedge clk);
        if (resets % 2 == 1) begin
          paddr  = random_address();
          pwrite = $urandom_range(0, 1);
          pwdata = $urandom;
          pstrb  = pwrite ? 4'hF : 4'h0;
          psel   = 1'b1;
        end
        @(negedge clk);
        rst_n = 1'b1;
        first_cycle = 1'b1;
        model_reset();
        if (resets % 2 == 1) begin
          penable = 1'b1;
          bus_state = BUS_ACCESS;
          bus_wait = 1'b1;
          setup_in_reset = 1'b1;
        end else begin
          bus_state = BUS_IDLE;
          start_access = 1'b1;
          first_cycle_accesses++;
        end
        resets++;
      end

      run_cycle(start_access);
      @(negedge clk);
    end

    $display("reads %0d writes %0d refused %0d flushes %0d resets %0d", reads, writes, refused,
             flushes, resets);
    $display("accesses set up in cycle 0 %0d, access phases waiting in cycle 0 %0d",
             first_cycle_accesses, first_cycle_waits);
    $display("collisions: counter clear and event %0d, status clear and event %0d",
             clear_collisions, status_collisions);

    if (reads < 1000 || writes < 1000 || refused < 100 || flushes < 10 || clear_collisions == 0 ||
        status_collisions == 0 || resets == 0 || first_cycle_accesses == 0 ||
        first_cycle_waits == 0) begin
      fail("a case was not reached");
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule

// Slot rotation unit test: random claims, core done reports, output releases, flushes and resets
// against a queue of items kept in claim order
`timescale 1ns / 1ps

module tb_dispatch #(
    parameter int unsigned NUM_CORES  = 2,
    parameter int          NUM_CYCLES = 40000
);
  import lsd_ldpc_pkg::*;

  localparam int unsigned NUM_SLOTS = 2 * NUM_CORES;
  localparam int unsigned SLOT_W = 3;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // Unit ports
  logic dispatch_input_free;
  logic [SLOT_W-1:0] dispatch_input_slot;
  logic input_dispatch_claim;
  item_meta_t input_dispatch_meta;
  logic [NUM_CORES-1:0] core_dispatch_done_valid;
  logic [NUM_CORES-1:0] core_dispatch_done_slot;
  decode_status_t [NUM_CORES-1:0] core_dispatch_done_status;
  logic dispatch_output_valid;
  logic [SLOT_W-1:0] dispatch_output_slot;
  item_meta_t dispatch_output_meta;
  decode_status_t dispatch_output_status;
  logic output_dispatch_release;
  logic output_dispatch_sending;
  logic dispatch_regs_busy;
  logic regs_flush;

  lsd_ldpc_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dispatch_input_free      (dispatch_input_free),
      .dispatch_input_slot      (dispatch_input_slot),
      .input_dispatch_claim     (input_dispatch_claim),
      .input_dispatch_meta      (input_dispatch_meta),
      .core_dispatch_done_valid (core_dispatch_done_valid),
      .core_dispatch_done_slot  (core_dispatch_done_slot),
      .core_dispatch_done_status(core_dispatch_done_status),
      .dispatch_output_valid    (dispatch_output_valid),
      .dispatch_output_slot     (dispatch_output_slot),
      .dispatch_output_meta     (dispatch_output_meta),
      .dispatch_output_status   (dispatch_output_status),
      .output_dispatch_release  (output_dispatch_release),
      .output_dispatch_sending  (output_dispatch_sending),
      .dispatch_regs_busy       (dispatch_regs_busy),
      .regs_flush               (regs_flush)
  );

  // Reference: the items in the slots, oldest first
  typedef struct {
    int             slot;
    item_meta_t     meta;
    logic           done;
    decode_status_t status;
    int             done_time;
  } item_t;

  item_t items[$];
  int fill_slot;
  int output_slot;

  // Output side model
  logic sending;
  int send_delay;
  int beats_left;

  int errors;
  int cycle;
  int claims;
  int markers;
  int releases;
  int done_reports;
  int flushes_sending;
  int flushes_idle;
  int flushes_with_release;
  int flushes_with_done;
  int full_cycles;
  int empty_cycles;
  int resets;

  function automatic int next(int slot);
    return (slot + 1) % NUM_SLOTS;
  endfunction

  function automatic item_meta_t random_meta();
    item_meta_t meta;
    meta = item_meta_t'({$urandom, $urandom});
    meta.marker = ($urandom_range(0, 4) == 0);
    if (!meta.marker) begin
      meta.framing_error = 1'b0;
      meta.config_error  = 1'b0;
    end
    return meta;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic reference_reset();
    items.delete();
    fill_slot = 0;
    output_slot = 0;
    sending = 1'b0;
    send_delay = 0;
    beats_left = 0;
  endtask

  // Outputs against the reference
  task automatic check_outputs();
    logic expect_valid;
    expect_valid = (items.size() > 0) && items[0].done;
    if (dispatch_input_free !== (items.size() < NUM_SLOTS)) fail("input free");
    if (dispatch_input_slot !== SLOT_W'(fill_slot)) fail("fill slot");
    if (dispatch_output_slot !== SLOT_W'(output_slot)) fail("output slot");
    if (dispatch_output_valid !== expect_valid) fail("output valid");
    if (dispatch_regs_busy !== (items.size() > 0)) fail("busy");
    if (expect_valid) begin
      if (dispatch_output_meta !== items[0].meta) fail("output item data");
      if (dispatch_output_status !== items[0].status) fail("output status");
    end
  endtask

  // One cycle of stimulus, with the reference stepped as the clock edge will step the unit
  task automatic drive_cycle();
    bit flush;
    bit claim;
    bit release_item;
    logic [NUM_CORES-1:0] done_valid;
    int done_item[NUM_CORES];

    int claim_percent;

    // Phases with a slow input, a slow output and both at speed
    case ((cycle / 1500) % 3)
      0: claim_percent = 60;
      1: claim_percent = 3;
      default: claim_percent = 90;
    endcase
    flush = ($urandom_range(0, 249) == 0);
    claim = (items.size() < NUM_SLOTS) && ($urandom_range(0, 99) < claim_percent);
    if (items.size() == NUM_SLOTS) full_cycles++;
    if (items.size() == 0) empty_cycles++;

    // Cores report done items whose time has come, at most one a core
    done_valid = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      done_item[core] = -1;
      for (int index = 0; index < items.size(); index++) begin
        if (!items[index].done && (items[index].slot % NUM_CORES == core) &&
            (items[index].done_time <= cycle) && (done_item[core] < 0 || $urandom_range(
                0, 1
            ))) begin
          done_item[core] = index;
        end
      end
      if (done_item[core] >= 0) done_valid[core] = ($urandom_range(0, 3) != 0);
    end

    // Output side: start sending some cycles after valid, release after some beats
    release_item = 1'b0;
    if (sending) begin
      if (beats_left == 0) release_item = 1'b1;
      else beats_left--;
    end else if ((items.size() > 0) && items[0].done) begin
      if (send_delay == 0) begin
        sending = 1'b1;
        beats_left = ((cycle / 1500) % 3 == 2) ? $urandom_range(10, 40) : $urandom_range(0, 14);
        send_delay = $urandom_range(0, 3);
      end else begin
        send_delay--;
      end
    end

    // Drive
    input_dispatch_claim = claim;
    input_dispatch_meta  = random_meta();
    for (int core = 0; core < NUM_CORES; core++) begin
      core_dispatch_done_valid[core] = done_valid[core];
      core_dispatch_done_slot[core] = (done_item[core] >= 0) ?
          1'(items[done_item[core]].slot / NUM_CORES) : 1'($urandom);
      core_dispatch_done_status[core] = decode_status_t'($urandom);
    end
    output_dispatch_sending = sending;
    output_dispatch_release = release_item;
    regs_flush = flush;

    // Step the reference
    for (int core = 0; core < NUM_CORES; core++) begin
      if (done_valid[core]) begin
        items[done_item[core]].done   = 1'b1;
        items[done_item[core]].status = core_dispatch_done_status[core];
        done_reports++;
      end
    end
    if (flush) begin
      if (done_valid != '0) flushes_with_done++;
      if (release_item) flushes_with_release++;
      if (sending) begin
        flushes_sending++;
        fill_slot = next(output_slot);
        items = items[0:0];
      end else begin
        flushes_idle++;
        fill_slot = output_slot;
        items.delete();
      end
    end else if (claim) begin
      item_t item;
      item.slot = fill_slot;
      item.meta = input_dispatch_meta;
      item.done = input_dispatch_meta.marker;
      item.status = '0;
      item.done_time = cycle + $urandom_range(1, 60);
      items.push_back(item);
      fill_slot = next(fill_slot);
      claims++;
      if (item.meta.marker) markers++;
    end
    if (release_item) begin
      void'(items.pop_front());
      output_slot = next(output_slot);
      sending = 1'b0;
      releases++;
    end
  endtask

  task automatic idle_inputs();
    input_dispatch_claim = 1'b0;
    input_dispatch_meta = '0;
    core_dispatch_done_valid = '0;
    core_dispatch_done_slot = '0;
    core_dispatch_done_status = '0;
    output_dispatch_release = 1'b0;
    output_dispatch_sending = 1'b0;
    regs_flush = 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    idle_inputs();
    reference_reset();
    // A falling edge, so the asynchronous reset acts whatever the initial values
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      check_outputs();

      // Reset in mid-traffic, then traffic again from the first cycle after it
      if ((cycle % 9973) == 9972) begin
        idle_inputs();
        #0.3ns rst_n = 1'b0;
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        reference_reset();
        resets++;
        check_outputs();
      end

      drive_cycle();
      @(negedge clk);
    end

    $display("claims %0d markers %0d done reports %0d releases %0d full %0d empty %0d cycles",
             claims, markers, done_reports, releases, full_cycles, empty_cycles);
    $display("flushes: sending %0d idle %0d with release %0d with done %0d, resets %0d",
             flushes_sending, flushes_idle, flushes_with_release, flushes_with_done, resets);

    // Every case must have been reached
    if (releases < 1000 || markers < 100 || full_cycles == 0 || empty_cycles == 0 ||
        flushes_sending == 0 ||
        flushes_idle == 0 || flushes_with_release == 0 || flushes_with_done == 0 || resets == 0) begin
      fail("a case was not reached");
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule

// Output unit test: random items of every code in a slot rotation, core models holding random hard
// decisions, a sink with random or constant tready, flushes and resets. Every beat is compared with
// the bits and sideband that the testbench cuts from the hard decisions itself. With +timing the
// sink is always ready and the test also checks the first-beat bound and one beat per cycle.
`timescale 1ns / 1ps

module tb_output #(
    parameter int unsigned NUM_CORES  = 2,
    parameter int unsigned READ_ROWS  = 1,
    parameter int          NUM_CYCLES = 60000
);
  import lsd_ldpc_pkg::*;

  localparam int unsigned NUM_SLOTS = 2 * NUM_CORES;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned BEAT_BITS = 128;
  localparam int unsigned FIRST_BEAT_BOUND = 4;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // Unit ports
  logic dispatch_output_valid;
  logic [SLOT_W-1:0] dispatch_output_slot;
  item_meta_t dispatch_output_meta;
  decode_status_t dispatch_output_status;
  logic output_dispatch_release;
  logic output_dispatch_sending;
  logic output_core_read_slot;
  logic [COLUMN_W-1:0] output_core_read_column;
  bit_row_t [NUM_CORES-1:0][READ_ROWS-1:0] core_output_read_bits;
  logic m_axis_bits_tvalid;
  logic m_axis_bits_tready;
  logic [OUT_DATA_W-1:0] m_axis_bits_tdata;
  logic m_axis_bits_tlast;
  logic [OUT_USER_W-1:0] m_axis_bits_tuser;
  logic output_regs_codeword;
  logic output_regs_criterion_fail;
  logic output_regs_job_end;
  logic output_regs_sending;
  logic regs_flush;

  lsd_ldpc_output #(
      .NUM_CORES(NUM_CORES),
      .READ_ROWS(READ_ROWS)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .dispatch_output_valid     (dispatch_output_valid),
      .dispatch_output_slot      (dispatch_output_slot),
      .dispatch_output_meta      (dispatch_output_meta),
      .dispatch_output_status    (dispatch_output_status),
      .output_dispatch_release   (output_dispatch_release),
      .output_dispatch_sending   (output_dispatch_sending),
      .output_core_read_slot     (output_core_read_slot),
      .output_core_read_column   (output_core_read_column),
      .core_output_read_bits     (core_output_read_bits),
      .m_axis_bits_tvalid        (m_axis_bits_tvalid),
      .m_axis_bits_tready        (m_axis_bits_tready),
      .m_axis_bits_tdata         (m_axis_bits_tdata),
      .m_axis_bits_tlast         (m_axis_bits_tlast),
      .m_axis_bits_tuser         (m_axis_bits_tuser),
      .output_regs_codeword      (output_regs_codeword),
      .output_regs_criterion_fail(output_regs_criterion_fail),
      .output_regs_job_end       (output_regs_job_end),
      .output_regs_sending       (output_regs_sending),
      .regs_flush                (regs_flush)
  );

  // Core models: hard decisions of every slot, read one cycle after the address
  bit_row_t hard[NUM_CORES][2][BLOCK_COLUMNS];

  always_ff @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int row = 0; row < READ_ROWS; row++) begin
        int column;
        column = int'(output_core_read_column) + row;
        if (column < BLOCK_COLUMNS) begin
          core_output_read_bits[core][row] <= hard[core][output_core_read_slot][column];
        end else begin
          core_output_read_bits[core][row] <= {$urandom, $urandom, $urandom};
        end
      end
    end
  end

  // Reference: items in the slots, oldest first
  typedef struct {
    int               slot;
    item_meta_t       meta;
    decode_status_t   status;
    logic [N_MAX-1:0] bits;
    int               done_cycle;
    logic             started;
    logic             flushed;
    int               beats_taken;
    int               first_valid_cycle;
  } item_t;

  item_t items[$];
  int fill_slot;
  int output_slot;
  int last_release_cycle;

  bit timing_mode;
  int errors;
  int cycle;
  int items_claimed;
  int items_sent;
  int markers_sent;
  int beats_sent;
  int flushes_sending;
  int flushes_idle;
  int flushes_stalled_mid_item;
  int flushes_before_first_beat;
  int flushed_items;
  int resets;
  int stall_cycles;
  int lengths_sent[3];
  int worst_first_beat;
  int gap_cycles;

  function automatic int next(int slot);
    return (slot + 1) % NUM_SLOTS;
  endfunction

  function automatic int lifting(length_e length);
    case (length)
      LENGTH_648: return 27;
      LENGTH_1296: return 54;
      default: return 81;
    endcase
  endfunction

  function automatic int info_columns(rate_e rate);
    case (rate)
      RATE_1_2: return 12;
      RATE_2_3: return 16;
      RATE_3_4: return 18;
      default:  return 20;
    endcase
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // New item in the fill slot, with fresh hard decisions in its core
  task automatic claim_item();
    item_t item;
    int z;
    int k;
    int info;
    int core;
    int local_slot;
    int pick;

    item.meta = item_meta_t'({$urandom, $urandom});
    item.meta.code.length = length_e'($urandom_range(0, 2));
    item.meta.marker = ($urandom_range(0, 6) == 0);
    z = lifting(item.meta.code.length);
    k = z * info_columns(item.meta.code.rate);

    // Information bits after shortening, with the beat edges often hit
    pick = $urandom_range(0, 5);
    case (pick)
      0: info = k;
      1: info = $urandom_range(1, k);
      2: info = BEAT_BITS * $urandom_range(1, k / BEAT_BITS);
      3: info = BEAT_BITS * $urandom_range(0, (k - 1) / BEAT_BITS) + 1;
      4: info = ($urandom_range(0, 1) == 1) ? 1 : k - 1;
      default: info = (k / BEAT_BITS) * BEAT_BITS - 1;
    endcase
    if (info < 1) info = 1;
    if (item.meta.marker) begin
      info = 0;
      item.meta.framing_error = $urandom_range(0, 1);
      item.meta.config_error = !item.meta.framing_error;
      item.meta.end_of_job = 1'b1;
    end else begin
      item.meta.framing_error = 1'b0;
      item.meta.config_error  = 1'b0;
    end
    item.meta.info_bits = BIT_INDEX_W'(info);

    item.slot = fill_slot;
    item.status = item.meta.marker ? '0 : decode_status_t'($urandom);
    item.started = 1'b0;
    item.flushed = 1'b0;
    item.beats_taken = 0;
    item.first_valid_cycle = -1;

    // Done some cycles later, a marker at once
    if (item.meta.marker) item.done_cycle = cycle;
    else if ($urandom_range(0, 3) == 0) item.done_cycle = cycle + $urandom_range(0, 3);
    else item.done_cycle = cycle + $urandom_range(20, 120);

    core = fill_slot % NUM_CORES;
    local_slot = fill_slot / NUM_CORES;
    for (int column = 0; column < BLOCK_COLUMNS; column++) begin
      hard[core][local_slot][column] = {$urandom, $urandom, $urandom};
    end
    item.bits = '0;
    for (int position = 0; position < info; position++) begin
      item.bits[position] = hard[core][local_slot][position/z][position%z];
    end

    items.push_back(item);
    fill_slot = next(fill_slot);
    items_claimed++;
  endtask

  function automatic logic head_done();
    return (items.size() > 0) && (items[0].done_cycle < cycle);
  endfunction

  // Expected beat of the head item
  task automatic check_beat();
    out_user_t user;
    int info;
    int beats;
    int first;
    int count;
    logic last;
    logic [OUT_DATA_W-1:0] data;

    user = out_user_t'(m_axis_bits_tuser);
    if (!head_done()) begin
      fail("beat without a done item");
      return;
    end
    info  = items[0].meta.info_bits;
    beats = items[0].meta.marker ? 1 : (info + BEAT_BITS - 1) / BEAT_BITS;
    first = BEAT_BITS * items[0].beats_taken;
    last  = (items[0].beats_taken == beats - 1);
    count = items[0].meta.marker ? 0 : (last ? info - first : BEAT_BITS);
    data  = '0;
    for (int lane = 0; lane < count; lane++) data[lane] = items[0].bits[first+lane];

    if (m_axis_bits_tdata !== data) fail($sformatf("tdata of beat %0d", items[0].beats_taken));
    if (m_axis_bits_tlast !== last) fail("tlast");
    if (user.job !== items[0].meta.job) fail("job");
    if (user.valid_bits !== OUT_COUNT_W'(count)) fail("valid bits");
    if (user.reserved !== '0) fail("reserved bits");
    if (last) begin
      if (user.criterion !== items[0].status.criterion) fail("criterion");
      if (user.iterations !== items[0].status.iterations) fail("iterations");
      if (user.end_of_job !== items[0].meta.end_of_job) fail("end of job");
      if (user.flushed !== items[0].flushed) fail("flushed");
      if (user.framing_error !== items[0].meta.framing_error) fail("framing error");
      if (user.config_error !== items[0].meta.config_error) fail("config error");
    end else begin
      if ({user.criterion, user.iterations, user.end_of_job, user.flushed, user.framing_error,
           user.config_error} !== '0) begin
        fail("status on a beat before the last");
      end
    end
  endtask

  task automatic reference_reset();
    items.delete();
    fill_slot = 0;
    output_slot = 0;
    last_release_cycle = -100;
  endtask

  task automatic drive_idle();
    dispatch_output_valid = 1'b0;
    dispatch_output_slot = '0;
    dispatch_output_meta = '0;
    dispatch_output_status = '0;
    m_axis_bits_tready = 1'b0;
    regs_flush = 1'b0;
  endtask

  // One cycle: drive, sample after the inputs settle, and step the reference over the clock edge
  task automatic run_cycle();
    logic flush;
    logic handshake;
    logic presented_last;
    int   phase;

    phase = (cycle / 2000) % 4;

    // Dispatch side
    dispatch_output_valid = head_done();
    dispatch_output_slot = SLOT_W'(output_slot);
    dispatch_output_meta = head_done() ? items[0].meta : item_meta_t'($urandom);
    dispatch_output_status = head_done() ? items[0].status : decode_status_t'($urandom);

    // Sink, from always ready to mostly stalled
    if (timing_mode) m_axis_bits_tready = 1'b1;
    else if (phase == 0) m_axis_bits_tready = 1'b1;
    else if (phase == 1) m_axis_bits_tready = ($urandom_range(0, 3) != 0);
    else if (phase == 2) m_axis_bits_tready = ($urandom_range(0, 3) == 0);
    else m_axis_bits_tready = $urandom_range(0, 1);

    flush = !timing_mode && ($urandom_range(0, 299) == 0);
    regs_flush = flush;

    #0.3ns;

    // Stream against the reference
    handshake = m_axis_bits_tvalid && m_axis_bits_tready;
    presented_last = m_axis_bits_tvalid && m_axis_bits_tlast;
    if (m_axis_bits_tvalid) begin
      check_beat();
      if (items.size() > 0 && !items[0].started) begin
        items[0].started = 1'b1;
        items[0].first_valid_cycle = cycle;
      end
    end
    if (m_axis_bits_tvalid && !m_axis_bits_tready) stall_cycles++;

    if (output_dispatch_sending !== (items.size() > 0 && items[0].started)) fail("sending");
    if (output_regs_sending !== output_dispatch_sending) fail("status sending");
    if (output_dispatch_release !== (handshake && m_axis_bits_tlast)) fail("release");
    if (output_regs_codeword !== (handshake && m_axis_bits_tlast && items.size() > 0 &&
                                  !items[0].meta.marker)) begin
      fail("codeword event");
    end
    if (output_regs_codeword && (output_regs_criterion_fail !== !items[0].status.criterion)) begin
      fail("criterion event");
    end
    if (!output_regs_codeword && output_regs_criterion_fail) fail("criterion event alone");
    if (output_regs_job_end !== (handshake && m_axis_bits_tlast && items.size() > 0 &&
                                 items[0].meta.end_of_job)) begin
      fail("job end event");
    end

    // First beat bound and one beat a cycle while the sink is ready
    if (timing_mode && head_done()) begin
      int ready_cycle;
      int limit;
      ready_cycle = (items[0].done_cycle > last_release_cycle) ? items[0].done_cycle :
          last_release_cycle;
      limit = ready_cycle + FIRST_BEAT_BOUND;
      if (!items[0].started && cycle == limit + 1) begin
        fail($sformatf(
             "no first beat %0d cycles after done (Z %0d, %0d bits)",
             FIRST_BEAT_BOUND,
             lifting(
                 items[0].meta.code.length
             ),
             items[0].meta.info_bits
             ));
      end
      if (items[0].started && !m_axis_bits_tvalid) begin
        gap_cycles++;
        if (gap_cycles <= 20) begin
          fail($sformatf(
               "gap between beats (Z %0d, beat %0d)",
               lifting(
                   items[0].meta.code.length
               ),
               items[0].beats_taken
               ));
        end
      end
      if (m_axis_bits_tvalid && items[0].beats_taken == 0 &&
          (cycle - ready_cycle) > worst_first_beat) begin
        worst_first_beat = cycle - ready_cycle;
      end
    end

    // Step the reference
    if (handshake && items.size() > 0) begin
      items[0].beats_taken++;
      beats_sent++;
    end
    if (flush) begin
      if (items.size() > 0 && items[0].started) begin
        flushes_sending++;
        if (m_axis_bits_tvalid && !m_axis_bits_tready && !m_axis_bits_tlast) begin
          flushes_stalled_mid_item++;
        end

        // A last beat already on the bus cannot change
        if (!presented_last) items[0].flushed = 1'b1;
        items = items[0:0];
        fill_slot = next(output_slot);
      end else begin
        flushes_idle++;
        if (head_done()) flushes_before_first_beat++;
        items.delete();
        fill_slot = output_slot;
      end
    end
    if (handshake && m_axis_bits_tlast && items.size() > 0) begin
      if (items[0].flushed) flushed_items++;
      if (items[0].meta.marker) markers_sent++;
      else lengths_sent[items[0].meta.code.length]++;
      void'(items.pop_front());
      output_slot = next(output_slot);
      last_release_cycle = cycle;
      items_sent++;
    end
    if (!flush && items.size() < NUM_SLOTS && $urandom_range(0, 99) < ((phase == 3) ? 5 : 40)) begin
      claim_item();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    timing_mode = $test$plusargs("timing");
    void'($urandom(seed));

    for (int core = 0; core < NUM_CORES; core++) begin
      for (int local_slot = 0; local_slot < 2; local_slot++) begin
        for (int column = 0; column < BLOCK_COLUMNS; column++) begin
          hard[core][local_slot][column] = '0;
        end
      end
    end

    drive_idle();
    reference_reset();
    // A falling edge, so the asynchronous reset acts whatever the initial values
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (m_axis_bits_tvalid !== 1'b0) fail("tvalid in reset");
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      // Reset in mid-traffic, then traffic again from the first cycle after it
      if (!timing_mode && (cycle % 14983) == 14982) begin
        drive_idle();
        #0.3ns rst_n = 1'b0;
        #0.1ns;
        if (m_axis_bits_tvalid !== 1'b0) fail("tvalid in reset");
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        reference_reset();
        resets++;
      end

      run_cycle();
      @(negedge clk);
    end

    $display("items claimed %0d sent %0d (648 %0d, 1296 %0d, 1944 %0d, markers %0d), beats %0d",
             items_claimed, items_sent, lengths_sent[0], lengths_sent[1], lengths_sent[2],
             markers_sent, beats_sent);
    $display(
        "stalled beats %0d, flushes: sending %0d (stalled mid-item %0d) idle %0d (item done %0d)",
        stall_cycles, flushes_sending, flushes_stalled_mid_item, flushes_idle,
        flushes_before_first_beat);
    $display("flushed items %0d, resets %0d", flushed_items, resets);
    if (timing_mode) begin
      $display("worst first beat %0d cycles after ready, %0d gap cycles", worst_first_beat,
               gap_cycles);
    end

    // Every case must have been reached
    if (items_sent < 500 || markers_sent < 20 || lengths_sent[0] < 50 || lengths_sent[1] < 50 ||
        lengths_sent[2] < 50) begin
      fail("too few items");
    end
    if (!timing_mode && (stall_cycles == 0 || flushes_sending == 0 || flushes_idle == 0 ||
                         flushes_stalled_mid_item == 0 || flushes_before_first_beat == 0 ||
                         flushed_items == 0 || resets == 0)) begin
      fail("a case was not reached");
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule

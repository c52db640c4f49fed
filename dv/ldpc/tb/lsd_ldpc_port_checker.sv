// Port rules of the decoder top: reset, input buffer, items in flight and output order
// Only FLUSH, the first flag and the job, count and marker fields of the buses are read
/* verilator lint_off UNUSEDSIGNAL */
module lsd_ldpc_port_checker #(
    parameter int unsigned NUM_CORES = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        s_axis_llr_tvalid,
    input logic        s_axis_llr_tready,
    input logic [ 4:0] s_axis_llr_tuser,
    input logic        m_axis_bits_tvalid,
    input logic        m_axis_bits_tready,
    input logic        m_axis_bits_tlast,
    input logic [23:0] m_axis_bits_tuser,
    input logic        irq,
    // The presented input beat, from the testbench: the items it completes (count in bits 1:0,
    // then {marker, job} of each), bit 17 set when it belongs to a job whose beats are taken one
    // at a time and bit 18 when that job is still open after it
    input logic [18:0] input_side
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int Slots = 2 * NUM_CORES;

  // Wait limit from the input's tready rule. Outside reset, FLUSH and the short-codeword pipeline,
  // tready is low only while both buffer halves hold codewords not yet copied, or while six or
  // more items wait for their slots. Slots are taken and freed in rotation, so the next slot of
  // the fill rotation is free whenever fewer than Slots items sit in slots. Either wait can
  // therefore last without end only while every slot is taken and two codewords or six items are
  // held besides, that is with Slots + 2 or more items held. With HeldForWait = Slots + 1 or
  // fewer, a slot is free. The older codeword of the buffer is then ready C_in cycles after its
  // last beat and copied (24 rows and the start), which frees its half, and the oldest waiting
  // item is claimed as soon as the one copy ahead of it ends, which shortens the queue. So
  // tready rises within LowLimit cycles. The claim and the registered tready are not bounded by
  // the specification, and we allow CopyMargin cycles for them.
  localparam int CIn = 8;
  localparam int CopyCycles = 24 + 1;
  localparam int CopyMargin = 15;
  localparam int HeldForWait = Slots + 1;
  localparam int LowLimit = CIn + CopyCycles + CopyMargin;
  localparam logic [11:0] RegCtrl = 12'h004;

  // Items waiting for their slots. Slots are claimed in rotation and freed when their item's
  // last beat is taken, so an item with Slots or more items ahead of it that have not left has
  // no slot yet. It waits from the handshake of the beat that completes it, and with WaitLimit or
  // more waiting the input takes no beat. A beat is decided three cycles after its handshake.
  localparam int DecideCycles = 3;
  localparam int WaitLimit = 6;

  // Items taken at the input and not yet left, in order, as {marker, job}, and the cycle of the
  // handshake that completed each
  logic [4:0] in_flight[$];
  longint in_flight_taken[$];

  // Last beat of a job whose beats are taken one at a time, which holds the next beat for
  // DecideCycles cycles
  longint short_taken;
  bit short_open;
  int held_codewords;
  int low_cycles;
  int errors = 0;
  bit after_reset;
  bit after_flush;
  bit flush_drop;
  bit dropping;
  bit packet_open;

  longint cycle = 0;
  int refused_beats = 0;
  longint first_refused = 0;

  function automatic void report();
    if (refused_beats > 0)
      $display(
          "FAIL %m: %0d input beats refused with fewer than six items and two codewords held, the first in cycle %0d",
          refused_beats,
          first_refused
      );
  endfunction

  function automatic int waiting_items(input bit codewords_only);
    int count = 0;
    for (int i = Slots; i < in_flight.size(); i++) begin
      if (codewords_only && in_flight[i][4]) continue;
      if (in_flight_taken[i] < cycle) count++;
    end
    return count;
  endfunction

  function automatic void error(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %m: %s in cycle %0d", message, cycle);
  endfunction

  // Reset: no port takes or offers a transfer
  always @(posedge clk) begin
    if (!rst_n && (s_axis_llr_tready || m_axis_bits_tvalid || pready || irq))
      error("tready, tvalid, pready or irq high in reset");
  end

  always @(negedge rst_n) begin
    #10ps;
    if (!rst_n && (s_axis_llr_tready !== 1'b0 || m_axis_bits_tvalid !== 1'b0 || pready !== 1'b0
                   || irq !== 1'b0))
      error("tready, tvalid, pready or irq not low as reset falls");
  end

  // The checker keeps its own state with blocking updates, sampled at every clock edge
  initial begin
    forever begin
      @(posedge clk);
      cycle = rst_n ? cycle + 1 : -1;
      if (!rst_n) begin
        in_flight.delete();
        in_flight_taken.delete();
        short_taken = -1;
        short_open = 0;
        held_codewords = 0;
        low_cycles = 0;
        after_reset = 1;
        after_flush = 0;
        flush_drop = 0;
        dropping = 0;
        packet_open = 0;
      end else begin
        logic flush_request;
        logic output_taken;
        flush_request = psel && penable && pready && pwrite && paddr == RegCtrl && pwdata[0];

        // Input buffer: a refused beat is flagged when fewer than six items and fewer than two
        // codewords are held (taken from the input, last beat not yet output), except in cycle 0
        // after reset, in the cycle after FLUSH and while a beat of a job of short codewords is
        // decided (three cycles). With more held, six items may wait for their slots or two codewords fill both
        // buffer halves, which the checker cannot see.
        if (s_axis_llr_tvalid && !s_axis_llr_tready && !after_reset && !after_flush
            && !(short_taken >= 0 && cycle <= short_taken + longint'(DecideCycles))) begin
          if (in_flight.size() < 6 && held_codewords < 2) begin
            refused_beats++;
            if (refused_beats == 1) first_refused = cycle;
            if (refused_beats <= 5)
              error($sformatf("input beat refused with %0d codewords and %0d markers held",
                              held_codewords, in_flight.size() - held_codewords));
          end
          if (in_flight.size() <= HeldForWait) low_cycles++;
          else low_cycles = 0;
          if (low_cycles == LowLimit + 1)
            error($sformatf(
                  "input beat waited %0d cycles while a slot or buffer half is free", low_cycles));
        end else begin
          low_cycles = 0;
        end
        if (after_flush && s_axis_llr_tready)
          error("s_axis_llr_tready high in the cycle after FLUSH");

        // Nothing is taken in cycle 0, which this first edge after reset closes
        if (after_reset && (s_axis_llr_tready || pready))
          error($sformatf("s_axis_llr_tready=%b pready=%b in cycle 0 after reset", s_axis_llr_tready,
                          pready));
        after_reset = 0;
        after_flush = 0;

        // Items completed at the input, except beats dropped after a flush
        if (s_axis_llr_tvalid && s_axis_llr_tready) begin
          int waiting;
          int waiting_codewords;

          // Beats the input must not take. Codewords without a slot sit in the buffer halves.
          waiting = waiting_items(0);
          waiting_codewords = waiting_items(1);
          if (waiting >= WaitLimit)
            error($sformatf("input beat taken with %0d items waiting for their slots", waiting));
          if (waiting_codewords >= 2)
            error("input beat taken while both buffer halves hold codewords without a slot");
          if (short_open && cycle <= short_taken + longint'(DecideCycles))
            error($sformatf(
                  "input beat taken %0d cycles after a beat of its job of short codewords",
                  cycle - short_taken));
          short_taken = input_side[17] ? cycle : short_taken;
          short_open  = input_side[17] && input_side[18];

          if (s_axis_llr_tuser[4]) dropping = 0;
          if (!dropping) begin
            for (int i = 0; i < int'(input_side[1:0]); i++) begin
              logic [4:0] item;
              item = input_side[2+5*i+:5];
              in_flight.push_back(item);
              in_flight_taken.push_back(cycle);
              if (!item[4]) held_codewords++;
            end
          end
        end
        if (held_codewords > Slots + 2)
          error(
              $sformatf(
              "%0d codewords held, more than %0d slots and two buffer halves", held_codewords, Slots
              ));

        // FLUSH takes effect in the cycle after its access phase and keeps only an item whose
        // output has started or whose first beat is presented in that cycle
        if (flush_drop) begin
          bit keep;
          keep = packet_open || m_axis_bits_tvalid;
          while (in_flight.size() > (keep ? 1 : 0)) begin
            void'(in_flight.pop_back());
            void'(in_flight_taken.pop_back());
          end
          held_codewords = (in_flight.size() == 1 && !in_flight[0][4]) ? 1 : 0;
          flush_drop = 0;
        end

        // Output order: each item of the input's order, its job and kind
        output_taken = m_axis_bits_tvalid && m_axis_bits_tready;
        if (m_axis_bits_tvalid && in_flight.size() == 0)
          error("m_axis_bits_tvalid with no item taken at the input");
        else if (output_taken && m_axis_bits_tlast) begin
          logic [4:0] item;
          item = in_flight.pop_front();
          void'(in_flight_taken.pop_front());
          if (m_axis_bits_tuser[3:0] != item[3:0])
            error($sformatf(
                  "item of job %0d left where job %0d was next", m_axis_bits_tuser[3:0], item[3:0]
                  ));
          if ((m_axis_bits_tuser[11:4] == 0) != item[4])
            error($sformatf(
                  "%s left where a %s was next",
                  item[4] ? "codeword" : "marker",
                  item[4] ? "marker" : "codeword"
                  ));
          if (!item[4]) held_codewords--;
        end
        if (output_taken) packet_open = !m_axis_bits_tlast;

        if (flush_request) begin
          flush_drop = 1;
          after_flush = 1;
          dropping = 1;
          short_open = 0;
        end
      end
    end
  end

  // Unknown values on the block's outputs
  property outputs_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {s_axis_llr_tready, m_axis_bits_tvalid, irq, pready}
    );
  endproperty

  assert_outputs_known :
  assert property (outputs_known)
  else $error("%m: unknown tready, tvalid, irq or pready");

endmodule

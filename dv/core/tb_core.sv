// Search core testbench: drives contexts at the fastest legal rate and checks every final list
// against the model and its timing against the schedule
module tb_core;
  import lsd_pkg::*;

  localparam int unsigned MAX_VECTORS = 512;
  localparam int unsigned SLOTS = NUM_SLOTS_PER_CORE;
  localparam int unsigned FIRST_T = 4;

  logic clk;
  logic rst_n = 1'b0;
  logic advance = 1'b0;
  logic flush = 1'b0;
  logic phase = 1'b0;
  logic ctx_valid = 1'b0;
  logic ctx_slot = 1'b0;
  lsd_ctx_t ctx = '0;
  lsd_cand_list_t [SLOTS-1:0] cand_list;

  lsd_core dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance({CORE_LEAVES{advance}}),
      .flush(flush),
      .phase(phase),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx_slot),
      .ctx(ctx),
      .cand_list(cand_list)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Vectors from the stimulus file
  typedef struct {
    int unsigned slot;
    int unsigned nt;
    int unsigned modulation;
    int unsigned k;
    int unsigned p;
    int unsigned count;
    lsd_ctx_t    ctx;
    longint      ped[MAX_K];
    longint      label[MAX_K];
    int unsigned s1;
    int          t;
    int          s;
    int          first_select;
    int          last_select;
    bit          dropped;
  } vector_t;

  vector_t vectors[MAX_VECTORS];
  int num_vectors = 0;
  int errors = 0;
  int freeze_percent = 0;
  int cycle = 0;
  int clocks = 0;
  int last_cycle = 0;
  int flush_after = -1;
  int flush_cycle = -1;
  bit flushed = 1'b0;

  task automatic fail(input string message);
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic read_stimulus(input string path);
    int fd;
    int code;
    int value;
    longint wide;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      vector_t v;
      code = $fscanf(fd, "%d %d %d %d %d %d", v.slot, v.nt, v.modulation, v.k, v.p, v.count);
      if (code != 6) break;
      v.ctx = '0;
      v.ctx.nt = 3'(v.nt);
      v.ctx.modulation = lsd_mod_e'(v.modulation);
      v.ctx.k = 4'(v.k);
      for (int i = 0; i < NUM_R; i++) begin
        code = $fscanf(fd, "%d", value);
        if (code != 1) begin
          $display("FAIL: short line in %s", path);
          $fatal(1);
        end
        if (value < 0 || value >= 2 ** R_W) begin
          $display("FAIL: R' value %0d out of range in %s", value, path);
          $fatal(1);
        end
        v.ctx.r[i] = R_W'(value);
      end
      for (int i = 0; i < MAX_LEVELS; i++) begin
        code = $fscanf(fd, "%d", value);
        if (code != 1) begin
          $display("FAIL: short line in %s", path);
          $fatal(1);
        end
        if (value < -(2 ** (Z_W - 1)) || value >= 2 ** (Z_W - 1)) begin
          $display("FAIL: z value %0d out of range in %s", value, path);
          $fatal(1);
        end
        v.ctx.z[i] = Z_W'(value);
      end
      for (int i = 0; i < int'(v.count); i++) begin
        code = $fscanf(fd, "%d %d", v.ped[i], wide);
        if (code != 2) begin
          $display("FAIL: short list in %s", path);
          $fatal(1);
        end
        v.label[i] = wide;
      end
      v.s1 = root_size(lsd_mod_e'(v.modulation), v.k);
      v.first_select = -1;
      v.last_select = -1;
      v.dropped = 1'b0;
      vectors[num_vectors] = v;
      num_vectors++;
    end
    $fclose(fd);
    if (num_vectors == 0) begin
      $display("FAIL: no vectors in %s", path);
      $fatal(1);
    end
  endtask

  // Fastest schedule under the acceptance rules of the interface document, in advance cycles
  int slot_last  [SLOTS];
  int slot_before[SLOTS];

  task automatic plan();
    int previous;
    previous = -1;
    for (int s = 0; s < int'(SLOTS); s++) begin
      slot_last[s]   = -1;
      slot_before[s] = -1;
    end
    for (int n = 0; n < num_vectors; n++) begin
      int t;
      int s;
      int slot;
      bit ok;
      slot = int'(vectors[n].slot);
      if (calc_p(
              vectors[n].nt, lsd_mod_e'(vectors[n].modulation), vectors[n].k
          ) != vectors[n].p) begin
        fail($sformatf(
             "vector %0d: package P %0d, model P %0d",
             n,
             calc_p(
                 vectors[n].nt, lsd_mod_e'(vectors[n].modulation), vectors[n].k
             ),
             vectors[n].p
             ));
      end
      // A flush in the middle of the previous vector drops every list not yet shown
      if (n == flush_after) begin
        flush_cycle = vectors[n-1].s + int'(vectors[n-1].p);
        for (int q = 0; q < n; q++) begin
          if (vectors[q].s + 2 * int'(vectors[q].p) + 5 > flush_cycle) vectors[q].dropped = 1'b1;
        end
        for (int i = 0; i < int'(SLOTS); i++) begin
          slot_last[i]   = -1;
          slot_before[i] = -1;
        end
        previous = -1;
      end
      t = FIRST_T;
      if (previous >= 0) t = vectors[previous].t + 1;
      if (n == flush_after) t = flush_cycle + 3;
      do begin
        s  = t + int'(T_ROOT) + (((t + int'(T_ROOT)) % 2 != slot) ? 1 : 0);
        ok = 1'b1;
        if (slot_last[slot] >= 0 &&
            s < vectors[slot_last[slot]].s + 2 * int'(vectors[slot_last[slot]].p))
          ok = 1'b0;
        if (slot_before[slot] >= 0 &&
            t < vectors[slot_before[slot]].s + 2 * int'(vectors[slot_before[slot]].p))
          ok = 1'b0;
        if (previous >= 0 && t < vectors[previous].t + int'((vectors[previous].s1 + 1) / 2))
          ok = 1'b0;
        if (!ok) t++;
      end while (!ok);
      vectors[n].t = t;
      vectors[n].s = s;
      slot_before[slot] = slot_last[slot];
      slot_last[slot] = n;
      previous = n;
      if (s + 2 * int'(vectors[n].p) + 12 > last_cycle)
        last_cycle = s + 2 * int'(vectors[n].p) + 12;
    end
  endtask

  // Context bus: the context is registered at the end of t - 1
  task automatic drive_inputs();
    ctx_valid = 1'b0;
    ctx_slot  = 1'b0;
    ctx       = '0;
    for (int n = 0; n < num_vectors; n++) begin
      if (vectors[n].t - 1 == cycle) begin
        ctx_valid = 1'b1;
        ctx_slot  = 1'(vectors[n].slot);
        ctx       = vectors[n].ctx;
      end
    end
    phase = cycle[0];
    flush = (flush_cycle >= 0) && (cycle == flush_cycle || cycle == flush_cycle + 1);
  endtask

  // Select observation for the measured P
  int slot_queue[SLOTS][$];

  task automatic observe_select();
    int slot;
    if (!advance || !dut.select_issue) return;
    slot = int'(dut.select_slot);
    if (dut.select_tag.first_vector) begin
      int n;
      n = -1;
      foreach (slot_queue[slot][i]) begin
        if (vectors[slot_queue[slot][i]].first_select < 0 && n < 0) n = slot_queue[slot][i];
      end
      if (n < 0) fail($sformatf("slot %0d starts a vector that was never sent", slot));
      else vectors[n].first_select = cycle;
    end
    if (dut.select_tag.last_vector) begin
      int n;
      n = -1;
      foreach (slot_queue[slot][i]) begin
        if (vectors[slot_queue[slot][i]].first_select >= 0 &&
            vectors[slot_queue[slot][i]].last_select < 0 && n < 0) begin
          n = slot_queue[slot][i];
        end
      end
      if (n < 0) fail($sformatf("slot %0d ends a vector that never started", slot));
      else vectors[n].last_select = cycle;
    end
  endtask

  // Candidate store: each slot shows its latest list from s + 2P + 5 on
  int shown[SLOTS];
  int compared = 0;

  task automatic check_store();
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      int n;
      n = -1;
      foreach (slot_queue[slot][i]) begin
        int q;
        q = slot_queue[slot][i];
        if (cycle >= vectors[q].s + 2 * int'(vectors[q].p) + 5 && !vectors[q].dropped) n = q;
      end
      if (flushed && n >= 0 && n < flush_after) n = -1;
      if (n < 0) begin
        if (cand_list[slot].valid) fail($sformatf("slot %0d shows a list before any", slot));
        continue;
      end
      if (!cand_list[slot].valid) begin
        fail($sformatf("slot %0d: vector %0d list not valid", slot, n));
        continue;
      end
      if (int'(cand_list[slot].count) != int'(vectors[n].count)) begin
        fail($sformatf(
             "slot %0d: vector %0d count %0d, expected %0d",
             slot,
             n,
             cand_list[slot].count,
             vectors[n].count
             ));
        continue;
      end
      for (int i = 0; i < int'(vectors[n].count); i++) begin
        lsd_cand_t got;
        got = cand_list[slot].cand[i];
        if (longint'(got.ped) != vectors[n].ped[i] || longint'(got.label) != vectors[n].label[i])
        begin
          fail($sformatf(
               "slot %0d: vector %0d entry %0d is (%0d, %08x), expected (%0d, %08x)",
               slot,
               n,
               i,
               got.ped,
               got.label,
               vectors[n].ped[i],
               vectors[n].label[i]
               ));
        end
      end
      if (shown[slot] != n) compared++;
      shown[slot] = n;
    end
  endtask

  // Final report
  task automatic report();
    int p_seen[4][4][13];
    int back_to_back;
    for (int n = 0; n < num_vectors; n++) begin
      int measured;
      if (vectors[n].dropped) continue;
      if (vectors[n].first_select != vectors[n].s) begin
        fail($sformatf(
             "vector %0d: first select at %0d, expected %0d",
             n,
             vectors[n].first_select,
             vectors[n].s
             ));
      end
      if (vectors[n].last_select < 0) begin
        fail($sformatf("vector %0d never finished", n));
        continue;
      end
      measured = (vectors[n].last_select - vectors[n].first_select) / 2 + 1;
      if (measured != int'(vectors[n].p)) begin
        fail($sformatf("vector %0d: measured P %0d, expected %0d", n, measured, vectors[n].p));
      end
      p_seen[vectors[n].nt-1][vectors[n].modulation][vectors[n].k] = measured;
    end

    // Back to back in one slot, the first selects are 2P apart
    back_to_back = 0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      for (int i = 1; i < slot_queue[slot].size(); i++) begin
        int a;
        int b;
        a = slot_queue[slot][i-1];
        b = slot_queue[slot][i];
        if (vectors[a].dropped || vectors[b].dropped) continue;
        if (vectors[b].s != vectors[a].s + 2 * int'(vectors[a].p)) continue;
        back_to_back++;
        if (vectors[b].first_select - vectors[a].first_select != 2 * int'(vectors[a].p)) begin
          fail($sformatf(
               "vectors %0d and %0d: first selects %0d apart, expected %0d",
               a,
               b,
               vectors[b].first_select - vectors[a].first_select,
               2 * vectors[a].p
               ));
        end
      end
    end

    if (back_to_back == 0) fail("no vector followed the previous one of its slot at 2P");
    $display("%0d vectors followed the previous one of their slot at exactly 2P", back_to_back);

    for (int nt = 1; nt <= 4; nt++) begin
      for (int m = 0; m < 4; m++) begin
        for (int k = 4; k <= 12; k++) begin
          if (p_seen[nt-1][m][k] != 0)
            $display("measured P: nt %0d mod %0d K %0d P %0d", nt, m, k, p_seen[nt-1][m][k]);
        end
      end
    end
  endtask

  initial begin
    string path;
    int unsigned seed;
    if (!$value$plusargs("stim=%s", path)) begin
      $display("FAIL: no +stim file");
      $fatal(1);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("freeze=%d", freeze_percent)) freeze_percent = 0;
    if (!$value$plusargs("flush_after=%d", flush_after)) flush_after = -1;
    void'($urandom(seed));
    read_stimulus(path);
    plan();
    for (int n = 0; n < num_vectors; n++) slot_queue[vectors[n].slot].push_back(n);
    for (int slot = 0; slot < int'(SLOTS); slot++) shown[slot] = -1;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (cycle <= last_cycle) begin
      @(negedge clk);
      advance = (freeze_percent == 0) || (int'($urandom_range(99, 0)) >= freeze_percent);
      drive_inputs();
      #1;
      observe_select();
      check_store();
      @(posedge clk);
      clocks++;
      if (advance) cycle++;
      if (flush && !flushed) begin
        flushed = 1'b1;
        for (int slot = 0; slot < int'(SLOTS); slot++) begin
          while (slot_queue[slot].size() > 0 && slot_queue[slot][0] < flush_after) begin
            void'(slot_queue[slot].pop_front());
          end
        end
      end
    end

    report();
    begin
      int expected;
      expected = 0;
      for (int n = 0; n < num_vectors; n++) expected += vectors[n].dropped ? 0 : 1;
      if (compared != expected) fail($sformatf("%0d of %0d lists seen", compared, expected));
      if (flush_after >= 0)
        $display("flush at cycle %0d dropped %0d vectors", flush_cycle, num_vectors - expected);
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors over %0d vectors", errors, num_vectors);
      $fatal(1);
    end
    $display("PASS: %0d vectors in %0d advance cycles (%0d clocks)", num_vectors, cycle, clocks);
    $finish;
  end

endmodule

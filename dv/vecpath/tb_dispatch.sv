// Dispatcher with the channel store and the rotation, against the model's schedule
module tb_dispatch #(
    parameter int NUM_CORES = 8
);
  import lsd_pkg::*;

  localparam int STORE_DEPTH = 64;
  localparam int ADDR_W = $clog2(STORE_DEPTH);
  localparam int MAX_VECTORS = 2048;
  localparam int NUM_ENTRIES = 2 * (STORE_DEPTH - 1);
  // Model times start at the first cycle after reset. We add an even offset, which leaves room to
  // fill the store first and keeps the slot parities.
  localparam longint OFFSET = 256;
  localparam int MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic advance;
  logic flush;

  // Vector stream and bank control
  logic s_axis_vec_tvalid;
  logic s_axis_vec_tready;
  logic [AXIS_IN_W-1:0] s_axis_vec_tdata;
  logic [VEC_USER_W-1:0] s_axis_vec_tuser;
  logic s_axis_vec_tlast;
  logic vec_bank_ok;
  logic vec_bank;
  lsd_cfg_t vec_cfg;
  lsd_cfg_t vec_cfg_next;
  logic vec_accept;
  logic vec_first;
  logic vec_last;
  logic vec_bank_release;
  logic vec_release_bank;
  logic err_unloaded;
  logic phase;

  // Store
  logic [1:0] bank_clear;
  logic qr_wr_valid;
  lsd_store_wr_t qr_wr;
  logic err_dup;
  logic store_rd_valid;
  logic store_rd_bank;
  logic [SUB_W-1:0] store_rd_subcarrier;
  logic store_valid;
  lsd_chan_entry_t store_entry;
  logic store_loaded;

  // Rotation
  logic rot_in_valid;
  logic [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh;
  logic [NUM_R-1:0][R_W-1:0] rot_in_r;
  lsd_iq_t [MAX_NR-1:0] rot_in_y;
  logic [2:0] rot_in_nt;
  logic [2:0] rot_in_nr;
  lsd_mod_e rot_in_modulation;
  logic [3:0] rot_in_k;
  logic rot_out_valid;
  lsd_ctx_t rot_out_ctx;

  // Cores and back end
  logic [NUM_CORES-1:0] core_ctx_valid;
  logic core_ctx_slot;
  lsd_ctx_t core_ctx;
  lsd_cand_list_t [NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list;
  lsd_cand_list_t [NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_next;
  logic be_valid;
  lsd_cand_list_t be_list;
  lsd_side_t be_side;

  lsd_chan_store #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            ({STORE_LEAVES{advance}}),
      .flush              (flush),
      .bank_clear         (bank_clear),
      .qr_wr_valid        (qr_wr_valid),
      .qr_wr              (qr_wr),
      .err_dup            (err_dup),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_valid        (store_valid),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded)
  );

  lsd_dispatch #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(STORE_DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            ({DISPATCH_LEAVES{advance}}),
      .flush              (flush),
      .s_axis_vec_tvalid  (s_axis_vec_tvalid),
      .s_axis_vec_tready  (s_axis_vec_tready),
      .s_axis_vec_tdata   (s_axis_vec_tdata),
      .s_axis_vec_tuser   (s_axis_vec_tuser),
      .s_axis_vec_tlast   (s_axis_vec_tlast),
      .vec_bank_ok        (vec_bank_ok),
      .vec_bank           (vec_bank),
      .vec_cfg            (vec_cfg),
      .vec_cfg_next       (vec_cfg_next),
      .vec_accept         (vec_accept),
      .vec_first          (vec_first),
      .vec_last           (vec_last),
      .vec_bank_release   (vec_bank_release),
      .vec_release_bank   (vec_release_bank),
      .err_unloaded       (err_unloaded),
      .phase              (phase),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded),
      .rot_in_valid       (rot_in_valid),
      .rot_in_qh          (rot_in_qh),
      .rot_in_r           (rot_in_r),
      .rot_in_y           (rot_in_y),
      .rot_in_nt          (rot_in_nt),
      .rot_in_nr          (rot_in_nr),
      .rot_in_modulation  (rot_in_modulation),
      .rot_in_k           (rot_in_k),
      .rot_out_valid      (rot_out_valid),
      .rot_out_ctx        (rot_out_ctx),
      .core_ctx_valid     (core_ctx_valid),
      .core_ctx_slot      (core_ctx_slot),
      .core_ctx           (core_ctx),
      .cand_list          (cand_list),
      .be_valid           (be_valid),
      .be_list            (be_list),
      .be_side            (be_side)
  );

  lsd_rotate u_rotate (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          ({ROTATE_LEAVES{advance}}),
      .flush            (flush),
      .rot_in_valid     (rot_in_valid),
      .rot_in_qh        (rot_in_qh),
      .rot_in_r         (rot_in_r),
      .rot_in_y         (rot_in_y),
      .rot_in_nt        (rot_in_nt),
      .rot_in_nr        (rot_in_nr),
      .rot_in_modulation(rot_in_modulation),
      .rot_in_k         (rot_in_k),
      .rot_out_valid    (rot_out_valid),
      .rot_out_ctx      (rot_out_ctx)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Vectors and their model times
  typedef struct {
    int segment;
    int job;
    lsd_cfg_t cfg;
    logic [SUB_W-1:0] subcarrier;
    bit last;
    bit first;
    longint present;
    longint bank_ready;
    longint accept;
    longint t;
    longint s;
    longint collect;
    longint p;
    int core;
    int slot;
    bit loaded;
    logic [MAX_NR*24-1:0] y;
    logic [MAX_LEVELS*Z_W-1:0] z;
  } vector_t;

  vector_t vectors[MAX_VECTORS];
  int num_vectors;
  lsd_chan_entry_t entries[2][STORE_DEPTH];
  logic entry_bank[NUM_ENTRIES];
  logic [SUB_W-1:0] entry_sub[NUM_ENTRIES];
  longint flush_at;
  int flush_cycles;

  task automatic load_files(input string dir);
    int file;
    int fields;
    int values[20];
    logic [MAX_NR*24-1:0] y;
    logic [MAX_LEVELS*Z_W-1:0] z;
    logic [CHAN_ENTRY_W-1:0] word;
    logic bank;
    logic [SUB_W-1:0] sub;

    file = $fopen({dir, "/entries.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open entries.txt");
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      fields = $fscanf(file, "%h %h %h\n", bank, sub, word);
      if (fields != 3) $fatal(1, "entries.txt too short");
      entry_bank[i] = bank;
      entry_sub[i] = sub;
      entries[bank][ADDR_W'(sub)] = lsd_chan_entry_t'(word);
    end
    $fclose(file);

    file = $fopen({dir, "/flush.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open flush.txt");
    fields = $fscanf(file, "%h %h\n", flush_at, flush_cycles);
    if (fields != 2) $fatal(1, "flush.txt unreadable");
    $fclose(file);

    file = $fopen({dir, "/vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open vectors.txt");
    num_vectors = 0;
    while (num_vectors < MAX_VECTORS) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11],
          values[12],
          values[13],
          values[14],
          values[15],
          values[16],
          values[17],
          values[18],
          values[19],
          y,
          z
      );
      if (fields <= 0) break;
      if (fields != 22) $fatal(1, "vectors.txt line %0d unreadable", num_vectors + 1);
      vectors[num_vectors].segment = values[0];
      vectors[num_vectors].job = values[1];
      vectors[num_vectors].cfg = '{
          nt: 3'(values[2]),
          nr: 3'(values[3]),
          modulation: lsd_mod_e'(values[4]),
          k: 4'(values[5]),
          llr_shift: 4'(values[6]),
          llr_clip: CLIP_W'(values[7])
      };
      vectors[num_vectors].subcarrier = SUB_W'(values[8]);
      vectors[num_vectors].last = values[9][0];
      vectors[num_vectors].present = longint'(values[10]) + OFFSET;
      vectors[num_vectors].bank_ready = longint'(values[11]) + OFFSET;
      vectors[num_vectors].accept = longint'(values[12]) + OFFSET;
      vectors[num_vectors].t = longint'(values[13]) + OFFSET;
      vectors[num_vectors].s = longint'(values[14]) + OFFSET;
      vectors[num_vectors].collect = longint'(values[15]) + OFFSET;
      vectors[num_vectors].p = longint'(values[16]);
      vectors[num_vectors].core = values[17];
      vectors[num_vectors].slot = values[18];
      vectors[num_vectors].loaded = values[19][0];
      vectors[num_vectors].y = y;
      vectors[num_vectors].z = z;
      vectors[num_vectors].first = (num_vectors == 0) ||
          (vectors[num_vectors-1].segment != values[0]) || (vectors[num_vectors-1].job != values[1]);
      num_vectors++;
    end
    $fclose(file);
    if (num_vectors == 0) $fatal(1, "no vectors read");
    flush_at += OFFSET;
  endtask

  // Candidate list that names its vector
  function automatic lsd_cand_list_t tag_list(input int number);
    lsd_cand_list_t list;
    list.valid = 1'b1;
    list.count = 4'(number);
    for (int i = 0; i < MAX_K; i++) begin
      list.cand[i] = {6'(i), 32'(number * 7919 + i), 32'(number)};
    end
    return list;
  endfunction

  int errors;
  int accepted;
  int contexts;
  int collected;
  int releases;
  int unloaded;
  int dropped;
  int frozen;
  int freeze_percent;
  int next_accept;
  int offered;
  int next_context;
  int next_collect;
  int next_list;
  int job;
  int flush_left;
  bit expect_release;
  bit expect_release_bank;
  bit expect_unloaded;
  longint advance_count;

  // Configuration of the next cycle, as the bank control gives it. The loop below shows the vector
  // after the last accepted one, so an acceptance now moves it on by one.
  always_comb begin
    int index;
    index = offered + int'(vec_accept);
    vec_cfg_next = (index < num_vectors) ? vectors[index].cfg : vec_cfg;
  end

  task automatic error(input string message);
    errors++;
    if (errors < 20) $display("ERROR advance cycle %0d: %s", advance_count - OFFSET, message);
  endtask

  // Checks of one advance cycle, numbered n
  task automatic check_advance_cycle(input longint n);
    logic [NUM_CORES-1:0] onehot;
    vector_t vector;
    lsd_side_t side;

    // Acceptance
    if (vec_accept) begin
      if (next_accept >= num_vectors) begin
        error("acceptance beyond the last vector");
      end else begin
        vector = vectors[next_accept];
        if (n != vector.accept) begin
          error($sformatf(
                "vector %0d accepted at %0d, model %0d",
                next_accept,
                n - OFFSET,
                vector.accept - OFFSET
                ));
        end
        if (vec_first !== vector.first || vec_last !== vector.last) error("vec_first or vec_last");
        accepted++;
        next_accept++;
      end
    end else if (next_accept < num_vectors && vectors[next_accept].accept == n) begin
      error($sformatf("vector %0d not accepted at its model cycle", next_accept));
    end

    // Context bus, one register after the rotation
    onehot = '0;
    if (next_context < next_accept && vectors[next_context].t - 1 == n) begin
      vector = vectors[next_context];
      onehot[vector.core] = 1'b1;
      if (core_ctx_slot !== 1'(vector.slot)) error("context slot");
      if (core_ctx.nt !== vector.cfg.nt || core_ctx.modulation !== vector.cfg.modulation ||
          core_ctx.k !== vector.cfg.k) begin
        error("context configuration");
      end
      if (vector.loaded) begin
        if (core_ctx.z !== vector.z) begin
          error($sformatf("vector %0d z %h, model %h", next_context, core_ctx.z, vector.z));
        end
        if (core_ctx.r !== entries[vector.job%2][ADDR_W'(vector.subcarrier)].r) begin
          error("context R");
        end
      end
      contexts++;
      next_context++;
    end
    if (core_ctx_valid !== onehot) begin
      error($sformatf("context valid %b, expected %b", core_ctx_valid, onehot));
    end

    // Collection into the back end register
    if (next_collect < next_accept && vectors[next_collect].collect + 1 == n) begin
      vector = vectors[next_collect];
      if (!be_valid) error($sformatf("vector %0d not collected", next_collect));
      if (be_list !== tag_list(next_collect)) begin
        error($sformatf("vector %0d list of vector %0d", next_collect, be_list.cand[0][31:0]));
      end
      side = be_side;
      if (side.last !== vector.last || side.error !== !vector.loaded ||
          side.subcarrier !== vector.subcarrier || side.llr_clip !== vector.cfg.llr_clip ||
          side.llr_shift !== vector.cfg.llr_shift || side.modulation !== vector.cfg.modulation ||
          side.nt !== vector.cfg.nt) begin
        error($sformatf("vector %0d side data", next_collect));
      end
      if (vector.loaded && (side.beta !== entries[vector.job%2][ADDR_W'(vector.subcarrier)].beta ||
          side.inv_nv !== entries[vector.job%2][ADDR_W'(vector.subcarrier)].inv_nv ||
          side.perm !== entries[vector.job%2][ADDR_W'(vector.subcarrier)].perm)) begin
        error($sformatf("vector %0d side data from the entry", next_collect));
      end
      collected++;
      next_collect++;
    end else if (be_valid) begin
      error("collection without a vector due");
    end

    if (phase !== n[0]) error("phase");
  endtask

  initial begin
    string dir;
    int seed;
    int cycle;
    bit was_advance;
    bit was_flush;
    longint n;
    vector_t vector;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("freeze=%d", freeze_percent)) freeze_percent = 0;
    void'($urandom(seed));
    load_files(dir);

    errors = 0;
    accepted = 0;
    contexts = 0;
    collected = 0;
    releases = 0;
    unloaded = 0;
    dropped = 0;
    frozen = 0;
    next_accept = 0;
    offered = 0;
    next_context = 0;
    next_collect = 0;
    next_list = 0;
    job = 0;
    flush_left = 0;
    expect_release = 0;
    expect_release_bank = 0;
    expect_unloaded = 0;
    advance_count = 0;

    rst_n = 1'b0;
    advance = 1'b1;
    flush = 1'b0;
    s_axis_vec_tvalid = 1'b0;
    s_axis_vec_tdata = '0;
    s_axis_vec_tuser = '0;
    s_axis_vec_tlast = 1'b0;
    vec_bank_ok = 1'b0;
    vec_bank = 1'b0;
    vec_cfg = CFG_RESET;
    bank_clear = '0;
    qr_wr_valid = 1'b0;
    qr_wr = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      cand_list[c] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < MAX_CYCLES; cycle++) begin
      @(posedge clk);
      was_advance = advance;
      was_flush = flush;
      n = advance_count;

      // Event pulses of the previous advance cycle
      if (vec_bank_release !== expect_release) error("vec_bank_release");
      if (vec_bank_release && vec_release_bank !== expect_release_bank) error("released bank");
      if (err_unloaded !== expect_unloaded) error("err_unloaded");
      if (vec_bank_release) releases++;
      if (err_unloaded) unloaded++;
      if (err_dup) error("err_dup with every entry written once");
      if (store_valid !== rot_in_valid) error("store output and rotation input out of step");
      if (vec_accept !== (s_axis_vec_tvalid && s_axis_vec_tready && !was_flush)) begin
        error("vec_accept is not the handshake");
      end
      expect_release  = 0;
      expect_unloaded = 0;
      if (was_advance && !was_flush) begin
        for (int v = next_collect; v < next_accept; v++) begin
          if (vectors[v].accept + 3 == n) begin
            expect_release = vectors[v].last;
            expect_release_bank = 1'(vectors[v].job % 2);
            expect_unloaded = !vectors[v].loaded;
          end
        end
      end

      if (was_flush) begin
        // Everything in flight is dropped, the job and vector numbers restart
        if (vec_accept) error("acceptance during flush");
        dropped += next_accept - next_collect;
        next_context = next_accept;
        next_collect = next_accept;
        next_list = next_accept;
        job = 0;
      end else if (was_advance) begin
        check_advance_cycle(n);
      end else begin
        frozen++;
      end
      if (was_advance) advance_count++;
      if (vec_accept && !was_flush && s_axis_vec_tlast) job++;

      // Lists of the candidate stores, valid from s + 2P + 5
      if (was_advance) begin
        // Several lists can turn valid together, so they are merged before one update
        cand_next = cand_list;
        for (int v = next_list; v < next_accept; v++) begin
          if (vectors[v].s + 2 * vectors[v].p + 5 == advance_count) begin
            cand_next[vectors[v].core][vectors[v].slot] = tag_list(v);
          end
        end
        cand_list <= cand_next;
        while (next_list < next_accept && vectors[next_list].s + 2 * vectors[next_list].p + 5 <=
               advance_count) begin
          next_list++;
        end
      end

      // Store contents first, the model's cycle 0 comes after them
      if (cycle < NUM_ENTRIES) begin
        qr_wr_valid <= 1'b1;
        qr_wr.bank <= entry_bank[cycle];
        qr_wr.subcarrier <= entry_sub[cycle];
        qr_wr.entry <= entries[entry_bank[cycle]][ADDR_W'(entry_sub[cycle])];
      end else begin
        qr_wr_valid <= 1'b0;
      end

      // Flush
      if (flush_left > 0) begin
        flush_left--;
        flush <= (flush_left != 0);
      end else if (advance_count == flush_at && !was_flush && flush_at > 0) begin
        flush_left = flush_cycles;
        flush <= 1'b1;
        flush_at = -1;
      end

      // Source and bank control for the next cycle
      if (flush_left > 0) begin
        // A beat offered during the flush is taken and dropped
        s_axis_vec_tvalid <= 1'b1;
        s_axis_vec_tdata <= '1;
        s_axis_vec_tuser <= '0;
        s_axis_vec_tlast <= 1'b1;
        vec_bank_ok <= 1'b0;
      end else if (next_accept < num_vectors) begin
        vector = vectors[next_accept];
        s_axis_vec_tvalid <= (advance_count >= vector.present);
        s_axis_vec_tdata <= AXIS_IN_W'(vector.y) | ({AXIS_IN_W{1'b1}} << (24 * vector.cfg.nr));
        s_axis_vec_tuser <= vector.subcarrier;
        s_axis_vec_tlast <= vector.last;
        vec_bank_ok <= (advance_count >= vector.bank_ready);
        vec_bank <= 1'(job % 2);
        if (vector.job % 2 != job % 2) error("testbench job count lost");
      end else begin
        s_axis_vec_tvalid <= 1'b0;
        vec_bank_ok <= 1'b0;
      end
      if (next_accept < num_vectors) begin
        vec_cfg <= vectors[next_accept].cfg;
      end
      offered <= next_accept;

      advance <= ($urandom_range(99) >= freeze_percent);

      if (next_collect == num_vectors && next_accept == num_vectors) break;
    end

    $display(
        "dispatch: %0d vectors, %0d accepted, %0d contexts, %0d collected, %0d dropped by the flush",
        num_vectors, accepted, contexts, collected, dropped);
    $display("dispatch: %0d bank releases, %0d unloaded, %0d frozen cycles, %0d errors", releases,
             unloaded, frozen, errors);
    if (cycle >= MAX_CYCLES) error("time-out");
    if (accepted != num_vectors || collected + dropped != num_vectors || dropped == 0 ||
        unloaded == 0 || (freeze_percent != 0 && frozen == 0)) begin
      error("incomplete run");
    end
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

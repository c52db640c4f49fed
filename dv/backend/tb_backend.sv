// Back-end testbench that checks every beat and its cycle against the model
module tb_backend;
  import lsd_pkg::*;

  localparam int unsigned OFFSET = 8;
  localparam int unsigned MAX_VECTORS = 20000;
  localparam int unsigned FIELDS = 15;

  logic clk;
  logic rst_n;
  logic advance;
  logic flush;
  logic be_valid;
  lsd_cand_list_t be_list;
  lsd_side_t be_side;
  logic beat_valid;
  logic [AXIS_OUT_W-1:0] beat_llr;
  logic [LLR_USER_W-1:0] beat_user;
  logic beat_last;

  lsd_backend dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   ({BACKEND_LEAVES{advance}}),
      .flush     (flush),
      .be_valid  (be_valid),
      .be_list   (be_list),
      .be_side   (be_side),
      .beat_valid(beat_valid),
      .beat_llr  (beat_llr),
      .beat_user (beat_user),
      .beat_last (beat_last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus and expected beats
  typedef struct {
    int unsigned gap;
    lsd_cand_list_t list;
    lsd_side_t side;
    logic [AXIS_OUT_W-1:0] llr;
    logic [LLR_USER_W-1:0] user;
    logic last;
  } vector_t;

  vector_t vectors[$];

  task automatic load_files(input string stim_name, input string expect_name);
    int stim_file;
    int expect_file;
    logic [63:0] field[FIELDS];
    logic [PED_W-1:0] ped;
    logic [LABEL_W-1:0] label;
    vector_t vector;
    stim_file   = $fopen(stim_name, "r");
    expect_file = $fopen(expect_name, "r");
    if (stim_file == 0 || expect_file == 0)
      $fatal(1, "cannot open %s or %s", stim_name, expect_name);
    while (!$feof(
        stim_file
    )) begin
      if ($fscanf(stim_file, "%h", field[0]) != 1) break;
      for (int f = 1; f < FIELDS; f++) begin
        if ($fscanf(stim_file, "%h", field[f]) != 1) $fatal(1, "short stimulus line");
      end
      vector.gap = int'(field[0]);
      vector.side = '0;
      vector.side.nt = 3'(field[1]);
      vector.side.modulation = lsd_mod_e'(field[2]);
      vector.list = '0;
      vector.list.valid = 1'b1;
      vector.list.count = 4'(field[3]);
      vector.side.error = field[4][0];
      vector.side.last = field[5][0];
      vector.side.subcarrier = SUB_W'(field[6]);
      vector.side.llr_clip = CLIP_W'(field[7]);
      vector.side.llr_shift = 4'(field[8]);
      vector.side.inv_nv = INV_NV_W'(field[9]);
      vector.side.beta = BETA_W'(field[10]);
      for (int k = 0; k < MAX_NT; k++) vector.side.perm[k] = 2'(field[11+k]);
      for (int i = 0; i < MAX_K; i++) begin
        lsd_cand_t cand;
        if ($fscanf(stim_file, "%h %h", ped, label) != 2) $fatal(1, "short candidate list");
        cand.ped = ped;
        cand.label = label;
        vector.list.cand[i] = cand;
      end
      if ($fscanf(expect_file, "%h %h %h", vector.llr, vector.user, vector.last) != 3) begin
        $fatal(1, "expected file shorter than the stimulus");
      end
      vectors.push_back(vector);
    end
    $fclose(stim_file);
    $fclose(expect_file);
  endtask

  // Beats in flight
  typedef struct {
    int unsigned index;
    longint unsigned due;
  } pending_t;

  pending_t pending[$];
  int unsigned errors = 0;
  int unsigned beats = 0;
  int unsigned dropped = 0;

  task automatic report_mismatch(input int unsigned index, input string what);
    errors++;
    if (errors <= 20) $display("error: vector %0d %s", index, what);
  endtask

  task automatic check_beat(input pending_t item);
    vector_t vector;
    vector = vectors[item.index];
    beats++;
    for (int lane = 0; lane < NUM_LLR; lane++) begin
      logic signed [LLR_W-1:0] seen;
      logic signed [LLR_W-1:0] wanted;
      seen   = beat_llr[LLR_W*lane+:LLR_W];
      wanted = vector.llr[LLR_W*lane+:LLR_W];
      if (seen !== wanted) begin
        report_mismatch(item.index, $sformatf(
                        "lane %0d is %0d, expected %0d (nt %0d mod %0d)",
                        lane,
                        seen,
                        wanted,
                        vector.side.nt,
                        vector.side.modulation
                        ));
      end
    end
    if (beat_user !== vector.user) begin
      report_mismatch(item.index, $sformatf("user %h, expected %h", beat_user, vector.user));
    end
    if (beat_last !== vector.last) begin
      report_mismatch(item.index, $sformatf("last %b, expected %b", beat_last, vector.last));
    end
  endtask

  // Cycle loop
  // Inputs and advance change at the falling edge, and the outputs of the cycle are checked there
  // too, so nothing races the rising edge.
  initial begin
    string stim_name;
    string expect_name;
    int unsigned seed;
    int unsigned freeze_percent;
    int unsigned flush_permille;
    int unsigned next;
    int unsigned spacing;
    int unsigned need;
    longint unsigned advance_cycle;
    logic previous_valid;
    logic [AXIS_OUT_W-1:0] previous_llr;
    logic [LLR_USER_W-1:0] previous_user;
    logic previous_last;
    logic previous_frozen;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("expect=%s", expect_name)) $fatal(1, "+expect= missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("freeze=%d", freeze_percent)) freeze_percent = 0;
    if (!$value$plusargs("flush=%d", flush_permille)) flush_permille = 0;
    load_files(stim_name, expect_name);
    if (vectors.size() == 0) $fatal(1, "no stimulus");
    if (vectors.size() > MAX_VECTORS) $fatal(1, "too many vectors");
    void'($urandom(seed));

    rst_n = 1'b0;
    advance = 1'b0;
    flush = 1'b0;
    be_valid = 1'b0;
    be_list = '0;
    be_side = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    next = 0;
    spacing = 0;
    need = 0;
    advance_cycle = 0;
    previous_frozen = 1'b0;
    previous_valid = 1'b0;
    previous_llr = '0;
    previous_user = '0;
    previous_last = 1'b0;

    while (next < vectors.size() || pending.size() != 0) begin
      @(negedge clk);
      advance = ($urandom_range(99) >= freeze_percent);
      flush   = next > 0 && $urandom_range(999) < flush_permille;

      // Outputs of this cycle
      if (previous_frozen && (beat_valid !== previous_valid || beat_llr !== previous_llr ||
                              beat_user !== previous_user || beat_last !== previous_last)) begin
        errors++;
        $display("error: output changed while advance was low, cycle %0d", advance_cycle);
      end
      if (advance) begin
        if (pending.size() != 0 && pending[0].due < advance_cycle) begin
          report_mismatch(pending[0].index, "beat missing");
          void'(pending.pop_front());
        end
        if (beat_valid) begin
          if (pending.size() != 0 && pending[0].due == advance_cycle) begin
            check_beat(pending.pop_front());
          end else begin
            errors++;
            $display("error: unexpected beat in advance cycle %0d", advance_cycle);
          end
        end else if (pending.size() != 0 && pending[0].due == advance_cycle) begin
          report_mismatch(pending[0].index, "beat missing in its cycle");
          void'(pending.pop_front());
        end
      end
      previous_frozen = !advance && !flush;
      previous_valid = beat_valid;
      previous_llr = beat_llr;
      previous_user = beat_user;
      previous_last = beat_last;

      // Inputs of this cycle
      if (next < vectors.size() && spacing >= need + vectors[next].gap) begin
        be_valid = 1'b1;
        be_list  = vectors[next].list;
        be_side  = vectors[next].side;
      end else begin
        be_valid = 1'b0;
        for (int i = 0; i < $bits(be_list); i++) be_list[i] = 1'($urandom());
        for (int i = 0; i < $bits(be_side); i++) be_side[i] = 1'($urandom());
      end

      // What the rising edge takes
      if (flush) begin
        // The beat of this cycle was checked above, and the rest in flight is dropped
        dropped += pending.size();
        pending.delete();
        if (be_valid) begin
          dropped++;
          next++;
        end
        need = 0;
      end else if (advance) begin
        if (be_valid) begin
          pending.push_back('{index: next, due: advance_cycle + 64'(be_side.nt) + 64'(OFFSET)});
          need = int'(be_side.nt);
          spacing = 1;
          next++;
        end else begin
          spacing++;
        end
      end
      if (advance) advance_cycle++;
    end

    repeat (4) @(negedge clk);
    if (beats + dropped != vectors.size()) begin
      errors++;
      $display("error: %0d beats and %0d dropped for %0d vectors", beats, dropped, vectors.size());
    end
    if (beats == 0) begin
      errors++;
      $display("error: no beat checked");
    end
    $display("%0d vectors, %0d beats checked, %0d dropped by flush, %0d cycles", vectors.size(),
             beats, dropped, advance_cycle);
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule

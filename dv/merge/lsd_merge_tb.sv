// Testbench of lsd_merge against a plain sort of the inputs
module lsd_merge_tb;
  import lsd_pkg::*;

  localparam int unsigned TAG_W = 4;
  localparam int unsigned KEY_W = PED_W + LABEL_W;
  localparam logic [PED_W-1:0] PED_TOP = '1;

  typedef enum int unsigned {
    KEYS_SPREAD,
    KEYS_TIED,
    KEYS_SATURATED
  } keys_e;

  typedef enum int unsigned {
    PLACE_RANDOM,
    PLACE_AHEAD,
    PLACE_BEHIND,
    PLACE_ALTERNATE
  } place_e;

  logic clk;
  logic rst_n;
  logic advance;
  logic cmp_valid;
  logic [TAG_W-1:0] cmp_tag;
  lsd_entry_t [MAX_K-1:0] cmp_list;
  logic [3:0] cmp_list_count;
  logic cmp_first;
  lsd_entry_t [MAX_CHILDREN-1:0] cmp_group;
  logic [2:0] cmp_group_count;
  logic [3:0] cmp_k;
  logic mrg_valid;
  logic [TAG_W-1:0] mrg_tag;
  lsd_entry_t [MAX_K-1:0] mrg_list;
  logic [3:0] mrg_list_count;

  lsd_merge #(
      .TAG_W(TAG_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .cmp_valid(cmp_valid),
      .cmp_tag(cmp_tag),
      .cmp_list(cmp_list),
      .cmp_list_count(cmp_list_count),
      .cmp_first(cmp_first),
      .cmp_group(cmp_group),
      .cmp_group_count(cmp_group_count),
      .cmp_k(cmp_k),
      .mrg_valid(mrg_valid),
      .mrg_tag(mrg_tag),
      .mrg_list(mrg_list),
      .mrg_list_count(mrg_list_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference
  lsd_entry_t [MAX_K-1:0] pending_list;
  logic [3:0] pending_count;
  lsd_entry_t [MAX_K-1:0] expected_list;
  logic [3:0] expected_count;
  logic [TAG_W-1:0] expected_tag;
  logic expected_valid;

  int unsigned checks;
  int unsigned errors;
  int unsigned drops;
  int unsigned stalls;

  // The residual b is not part of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(input lsd_entry_t entry);
    return {entry.ped, entry.label};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic sort_entries(inout lsd_entry_t entries[$]);
    for (int i = 1; i < entries.size(); i++) begin
      lsd_entry_t moving;
      int position;
      moving   = entries[i];
      position = i;
      while (position > 0 && key_of(
          entries[position-1]
      ) > key_of(
          moving
      )) begin
        entries[position] = entries[position-1];
        position--;
      end
      entries[position] = moving;
    end
  endtask

  task automatic reference();
    lsd_entry_t entries[$];
    if (!cmp_first) begin
      for (int i = 0; i < int'(cmp_list_count); i++) entries.push_back(cmp_list[i]);
    end
    for (int j = 0; j < int'(cmp_group_count); j++) entries.push_back(cmp_group[j]);
    sort_entries(entries);
    pending_count = (entries.size() < int'(cmp_k)) ? 4'(entries.size()) : cmp_k;
    if (entries.size() > int'(cmp_k)) drops++;
    pending_list = 'x;
    for (int p = 0; p < int'(pending_count); p++) pending_list[p] = entries[p];
  endtask

  // One clock with the reference pipeline register beside the design
  task automatic step();
    @(posedge clk);
    if (advance) begin
      expected_valid = cmp_valid;
      if (cmp_valid) begin
        expected_list  = pending_list;
        expected_count = pending_count;
        expected_tag   = cmp_tag;
      end
    end else begin
      stalls++;
    end

    @(negedge clk);
    if (mrg_valid !== expected_valid) begin
      errors++;
      $display("error: mrg_valid %b, expected %b", mrg_valid, expected_valid);
    end
    if (expected_valid) begin
      checks++;
      if (mrg_tag !== expected_tag || mrg_list_count !== expected_count) begin
        errors++;
        $display("error: tag %0d count %0d, expected tag %0d count %0d", mrg_tag, mrg_list_count,
                 expected_tag, expected_count);
      end
      for (int p = 0; p < int'(expected_count); p++) begin
        if (mrg_list[p] !== expected_list[p]) begin
          errors++;
          $display("error: position %0d holds ped %h label %h b %h, expected ped %h label %h b %h",
                   p, mrg_list[p].ped, mrg_list[p].label, mrg_list[p].b, expected_list[p].ped,
                   expected_list[p].label, expected_list[p].b);
        end
      end
    end
  endtask

  // Stimulus
  function automatic lsd_entry_t random_entry();
    lsd_entry_t entry;
    entry.ped   = PED_W'({$urandom, $urandom});
    entry.label = $urandom;
    entry.b     = B_W'($urandom);
    return entry;
  endfunction

  function automatic lsd_entry_t keyed_entry(input keys_e keys);
    lsd_entry_t entry;
    entry = random_entry();
    case (keys)
      KEYS_TIED: begin
        entry.ped   = 38'd5000 + PED_W'($urandom_range(1));
        entry.label = {4'($urandom_range(15)), 4'($urandom_range(15)), 24'd0};
      end
      KEYS_SATURATED: begin
        entry.ped   = PED_TOP - PED_W'($urandom_range(1));
        entry.label = {4'($urandom_range(15)), 4'($urandom_range(15)), 24'd0};
      end
      default: begin
        if ($urandom_range(3) == 0) entry.ped = PED_W'($urandom_range(4000));
      end
    endcase
    return entry;
  endfunction

  task automatic unique_entries(input int count, input keys_e keys, output lsd_entry_t entries[$]);
    entries = {};
    while (entries.size() < count) begin
      lsd_entry_t entry;
      logic taken;
      entry = keyed_entry(keys);
      taken = 1'b0;
      foreach (entries[n]) if (key_of(entries[n]) == key_of(entry)) taken = 1'b1;
      if (!taken) entries.push_back(entry);
    end
    sort_entries(entries);
  endtask

  // Drives one merge request and computes its reference
  task automatic apply(input logic [3:0] k, input logic first, input int list_count,
                       input int group_count, input keys_e keys, input place_e place);
    lsd_entry_t entries[$];
    logic in_group[$];
    int list_fill;
    int group_fill;

    unique_entries(list_count + group_count, keys, entries);
    for (int n = 0; n < entries.size(); n++) in_group.push_back(1'b0);
    case (place)
      PLACE_AHEAD:  for (int n = 0; n < group_count; n++) in_group[n] = 1'b1;
      PLACE_BEHIND: for (int n = 0; n < group_count; n++) in_group[entries.size()-1-n] = 1'b1;
      PLACE_ALTERNATE: begin
        for (int n = 0; n < group_count; n++) begin
          in_group[(n*entries.size())/group_count] = 1'b1;
        end
      end
      default: begin
        int placed;
        placed = 0;
        while (placed < group_count) begin
          int n;
          n = $urandom_range(entries.size() - 1);
          if (!in_group[n]) begin
            in_group[n] = 1'b1;
            placed++;
          end
        end
      end
    endcase

    for (int i = 0; i < MAX_K; i++) cmp_list[i] = random_entry();
    for (int j = 0; j < MAX_CHILDREN; j++) cmp_group[j] = random_entry();
    list_fill  = 0;
    group_fill = 0;
    foreach (entries[n]) begin
      if (in_group[n]) begin
        cmp_group[group_fill] = entries[n];
        group_fill++;
      end else begin
        cmp_list[list_fill] = entries[n];
        list_fill++;
      end
    end

    cmp_valid       = 1'b1;
    cmp_tag         = TAG_W'($urandom);
    cmp_k           = k;
    cmp_first       = first;
    cmp_list_count  = 4'(list_count);
    cmp_group_count = 3'(group_count);

    // On a first group the list is stale and must be ignored
    if (first) begin
      for (int i = 0; i < MAX_K; i++) cmp_list[i] = random_entry();
      cmp_list_count = 4'($urandom_range(15));
    end
    reference();
  endtask

  task automatic directed();
    keys_e  keys;
    place_e place;
    for (int key_mode = 0; key_mode < 3; key_mode++) begin
      keys = keys_e'(key_mode);
      for (int place_mode = 0; place_mode < 4; place_mode++) begin
        place = place_e'(place_mode);
        for (int unsigned k = MIN_K; k <= MAX_K; k++) begin
          for (int group_count = 1; group_count <= MAX_CHILDREN; group_count++) begin
            apply(4'(k), 1'b1, 0, group_count, keys, place);
            step();
            apply(4'(k), 1'b0, 0, group_count, keys, place);
            step();
            apply(4'(k), 1'b0, k, group_count, keys, place);
            step();
            apply(4'(k), 1'b0, k - 1, group_count, keys, place);
            step();
            apply(4'(k), 1'b0, $urandom_range(k), group_count, keys, place);
            step();
          end
        end
      end
    end
  endtask

  task automatic random_run(input int count);
    for (int n = 0; n < count; n++) begin
      int   k;
      logic first;
      k     = $urandom_range(MAX_K, MIN_K);
      first = $urandom_range(3) == 0;
      apply(4'(k), first, first ? 0 : $urandom_range(k), $urandom_range(MAX_CHILDREN, 1),
            keys_e'($urandom_range(2)), place_e'($urandom_range(3)));
      cmp_valid = $urandom_range(4) != 0;
      advance   = $urandom_range(4) != 0;
      step();
    end
  endtask

  initial begin
    string mode;
    int unsigned seed;
    int count;

    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;
    void'($urandom(seed));

    checks          = 0;
    errors          = 0;
    drops           = 0;
    stalls          = 0;
    expected_valid  = 1'b0;
    advance         = 1'b1;
    cmp_valid       = 1'b0;
    cmp_first       = 1'b0;
    cmp_tag         = '0;
    cmp_k           = 4'(MIN_K);
    cmp_list_count  = '0;
    cmp_group_count = '0;
    cmp_list        = '0;
    cmp_group       = '0;
    rst_n           = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (mode == "directed") directed();
    else random_run(count);

    cmp_valid = 1'b0;
    advance   = 1'b1;
    step();
    step();

    $display("mode %s seed %0d: %0d lists checked, %0d with dropped entries, %0d stalls", mode,
             seed, checks, drops, stalls);
    if (checks == 0 || drops == 0) begin
      $display("FAIL: stimulus did not exercise the merge");
      $fatal(1);
    end
    if (mode != "directed" && stalls == 0) begin
      $display("FAIL: no stall cycle was applied");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

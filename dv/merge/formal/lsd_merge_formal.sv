// Formal harness of lsd_merge with narrow keys and sorted, unique inputs
module lsd_merge_formal
  import lsd_pkg::*;
#(
    parameter int unsigned TAG_W = 2,
    parameter int unsigned PED_BITS = 2,
    parameter int unsigned LABEL_BITS = 2,
    parameter int unsigned B_BITS = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    advance,
    input logic                                    cmp_valid,
    input logic [       TAG_W-1:0]                 cmp_tag,
    input logic [       MAX_K-1:0][  PED_BITS-1:0] list_ped,
    input logic [       MAX_K-1:0][LABEL_BITS-1:0] list_label,
    input logic [       MAX_K-1:0][    B_BITS-1:0] list_b,
    input logic [             3:0]                 cmp_list_count,
    input logic                                    cmp_first,
    input logic [MAX_CHILDREN-1:0][  PED_BITS-1:0] group_ped,
    input logic [MAX_CHILDREN-1:0][LABEL_BITS-1:0] group_label,
    input logic [MAX_CHILDREN-1:0][    B_BITS-1:0] group_b,
    input logic [             2:0]                 cmp_group_count,
    input logic [             3:0]                 cmp_k
);

  localparam int unsigned KEY_W = PED_W + LABEL_W;
  localparam int unsigned NUM_INPUTS = MAX_K + MAX_CHILDREN;

  // Narrow keys, zero-extended into full entries
  lsd_entry_t [MAX_K-1:0] cmp_list;
  lsd_entry_t [MAX_CHILDREN-1:0] cmp_group;

  always_comb begin
    for (int unsigned i = 0; i < MAX_K; i++) begin
      cmp_list[i].ped   = PED_W'(list_ped[i]);
      cmp_list[i].label = LABEL_W'(list_label[i]);
      cmp_list[i].b     = B_W'(list_b[i]);
    end
    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      cmp_group[j].ped   = PED_W'(group_ped[j]);
      cmp_group[j].label = LABEL_W'(group_label[j]);
      cmp_group[j].b     = B_W'(group_b[j]);
    end
  end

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

  function automatic logic [KEY_W-1:0] key_of(input lsd_entry_t entry);
    return {entry.ped, entry.label};
  endfunction

  // Reset in the first cycle
  // The harness may use initial values, the design never does.
  logic started = 1'b0;
  logic fresh = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    fresh   <= advance && cmp_valid;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Input rules
  always_comb begin
    if (cmp_valid) begin
      assume (cmp_k >= 4'(MIN_K) && cmp_k <= 4'(MAX_K));
      assume (cmp_group_count <= 3'(MAX_CHILDREN));
      assume (cmp_first || cmp_list_count <= cmp_k);
      for (int unsigned i = 1; i < MAX_K; i++) begin
        for (int unsigned h = 0; h < i; h++) begin
          assume (cmp_first || 4'(i) >= cmp_list_count ||
                  key_of(cmp_list[h]) < key_of(cmp_list[i]));
        end
      end
      for (int unsigned j = 1; j < MAX_CHILDREN; j++) begin
        for (int unsigned h = 0; h < j; h++) begin
          assume (3'(j) >= cmp_group_count || key_of(cmp_group[h]) < key_of(cmp_group[j]));
        end
      end
      for (int unsigned i = 0; i < MAX_K; i++) begin
        for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
          assume (cmp_first || 4'(i) >= cmp_list_count || 3'(j) >= cmp_group_count ||
                  key_of(cmp_list[i]) != key_of(cmp_group[j]));
        end
      end
    end
  end

  // Copy of the inputs
  logic shadow_valid;
  logic [TAG_W-1:0] shadow_tag;
  logic [3:0] shadow_k;
  lsd_entry_t [NUM_INPUTS-1:0] shadow_entry;
  logic [NUM_INPUTS-1:0] shadow_present;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (advance) begin
      shadow_valid <= cmp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && cmp_valid) begin
      shadow_tag <= cmp_tag;
      shadow_k   <= cmp_k;
      for (int unsigned i = 0; i < MAX_K; i++) begin
        shadow_entry[i]   <= cmp_list[i];
        shadow_present[i] <= !cmp_first && 4'(i) < cmp_list_count;
      end
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        shadow_entry[MAX_K+j]   <= cmp_group[j];
        shadow_present[MAX_K+j] <= 3'(j) < cmp_group_count;
      end
    end
  end

  // Output rules
  logic count_ok;
  logic sorted_ok;
  logic subset_ok;
  logic smallest_ok;

  always_comb begin
    logic [4:0] inputs;
    logic [4:0] expected_count;
    logic found;
    logic kept;
    logic smaller;
    inputs = '0;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) inputs = inputs + 5'(shadow_present[n]);
    expected_count = (inputs < 5'(shadow_k)) ? inputs : 5'(shadow_k);
    count_ok = 5'(mrg_list_count) == expected_count;

    sorted_ok = 1'b1;
    subset_ok = 1'b1;
    for (int unsigned p = 0; p < MAX_K; p++) begin
      if (4'(p) < mrg_list_count) begin
        if (p > 0 && key_of(mrg_list[p-1]) >= key_of(mrg_list[p])) sorted_ok = 1'b0;
        found = 1'b0;
        for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
          if (shadow_present[n] && shadow_entry[n] == mrg_list[p]) found = 1'b1;
        end
        if (!found) subset_ok = 1'b0;
      end
    end

    // Against the last kept entry, which is the largest one when the list is sorted
    smallest_ok = 1'b1;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      kept = 1'b0;
      smaller = 1'b0;
      for (int unsigned p = 0; p < MAX_K; p++) begin
        if (4'(p) < mrg_list_count && mrg_list[p] == shadow_entry[n]) kept = 1'b1;
        if (4'(p) + 4'd1 == mrg_list_count && key_of(shadow_entry[n]) < key_of(mrg_list[p])) begin
          smaller = 1'b1;
        end
      end
      if (shadow_present[n] && !kept && smaller) smallest_ok = 1'b0;
    end
  end

  // Stage register of the design, one cycle ago
  localparam int unsigned STAGE_W = 1 + TAG_W + NUM_INPUTS * $bits(
      lsd_entry_t
  ) + NUM_INPUTS + 2 * MAX_K * MAX_CHILDREN + 4;

  logic [STAGE_W-1:0] stage;
  logic [STAGE_W-1:0] stage_before;
  logic hold_before = 1'b0;

  assign stage = {
    dut.valid_s1,
    dut.tag_s1,
    dut.list_s1,
    dut.group_s1,
    dut.list_valid_s1,
    dut.group_valid_s1,
    dut.group_ahead_s1,
    dut.list_ahead_s1,
    dut.count_s1
  };

  always_ff @(posedge clk) begin
    stage_before <= stage;
    hold_before  <= started && rst_n && !advance;
  end

  // Proof obligations
  // The list properties are checked in the cycle after a load. In any other cycle the stage
  // register and the copy of the inputs hold (hold_a or valid low), and the outputs are
  // combinational in the stage register, so those cycles repeat a checked one.
`ifdef PROVE_CONTROL
  valid_a :
  assert property (@(posedge clk) !started || mrg_valid == shadow_valid);
  tag_a :
  assert property (@(posedge clk) !started || !mrg_valid || mrg_tag == shadow_tag);
  count_a :
  assert property (@(posedge clk) !started || !mrg_valid || count_ok);
  hold_a :
  assert property (@(posedge clk) !hold_before || !rst_n || stage == stage_before);
`endif
`ifdef REACH
  full_drop_c :
  cover property (@(posedge clk) started && fresh && mrg_valid && mrg_list_count == 4'(MAX_K) &&
      shadow_present == '1);
  held_c :
  cover property (@(posedge clk) started && hold_before && mrg_valid);
`endif
`ifdef PROVE_SORTED
  sorted_a :
  assert property (@(posedge clk) !started || !fresh || !mrg_valid || sorted_ok);
`endif
`ifdef PROVE_SUBSET
  subset_a :
  assert property (@(posedge clk) !started || !fresh || !mrg_valid || subset_ok);
`endif
`ifdef PROVE_SMALLEST
  smallest_a :
  assert property (@(posedge clk) !started || !fresh || !mrg_valid || smallest_ok);
`endif

endmodule

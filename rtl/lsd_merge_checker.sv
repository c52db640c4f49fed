// Bound checker of lsd_merge, comparing each new list with its own copy of the inputs
module lsd_merge_checker
  import lsd_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            advance,
    input logic                                            cmp_valid,
    input logic       [       TAG_W-1:0]                   cmp_tag,
    input lsd_entry_t [       MAX_K-1:0]                   cmp_list,
    input logic       [             3:0]                   cmp_list_count,
    input logic                                            cmp_first,
    input lsd_entry_t [MAX_CHILDREN-1:0]                   cmp_group,
    input logic       [             2:0]                   cmp_group_count,
    input logic       [             3:0]                   cmp_k,
    input logic                                            mrg_valid,
    input logic       [       TAG_W-1:0]                   mrg_tag,
    input lsd_entry_t [       MAX_K-1:0]                   mrg_list,
    input logic       [             3:0]                   mrg_list_count,
    input logic       [       MAX_K-1:0][       MAX_K-1:0] list_select_s1,
    input logic       [       MAX_K-1:0][MAX_CHILDREN-1:0] group_select_s1
);

  localparam int unsigned KEY_W = PED_W + LABEL_W;
  localparam int unsigned NUM_INPUTS = MAX_K + MAX_CHILDREN;

  // The residual b is not part of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(input lsd_entry_t entry);
    return {entry.ped, entry.label};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Input rules
  logic input_list_sorted;
  logic input_group_sorted;
  logic input_keys_unique;
  logic input_counts_legal;

  always_comb begin
    input_list_sorted  = 1'b1;
    input_group_sorted = 1'b1;
    input_keys_unique  = 1'b1;
    for (int unsigned i = 1; i < MAX_K; i++) begin
      if (4'(i) < cmp_list_count && key_of(cmp_list[i-1]) >= key_of(cmp_list[i])) begin
        input_list_sorted = 1'b0;
      end
    end
    for (int unsigned j = 1; j < MAX_CHILDREN; j++) begin
      if (3'(j) < cmp_group_count && key_of(cmp_group[j-1]) >= key_of(cmp_group[j])) begin
        input_group_sorted = 1'b0;
      end
    end
    for (int unsigned i = 0; i < MAX_K; i++) begin
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        if (4'(i) < cmp_list_count && 3'(j) < cmp_group_count && key_of(
                cmp_list[i]
            ) == key_of(
                cmp_group[j]
            )) begin
          input_keys_unique = 1'b0;
        end
      end
    end
    input_counts_legal = cmp_k >= 4'(MIN_K) && cmp_k <= 4'(MAX_K) &&
        cmp_group_count <= 3'(MAX_CHILDREN);
  end

  // The list and its count are don't-care on the first group of a level
  input_list_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && !cmp_first |-> input_list_sorted);
  input_list_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && !cmp_first |-> cmp_list_count <= cmp_k);
  input_keys_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && !cmp_first |-> input_keys_unique);
  input_group_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> input_group_sorted);
  input_counts_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> input_counts_legal);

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
  logic [4:0] expected_count;
  logic output_count_ok;
  logic output_sorted;
  logic output_subset;
  logic output_smallest;
  logic output_one_hot;

  always_comb begin
    logic [4:0] inputs;
    logic found;
    logic kept;
    logic smaller_than_kept;
    found = 1'b0;
    kept = 1'b0;
    smaller_than_kept = 1'b0;
    inputs = '0;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      inputs = inputs + 5'(shadow_present[n]);
    end
    expected_count  = (inputs < 5'(shadow_k)) ? inputs : 5'(shadow_k);
    output_count_ok = 5'(mrg_list_count) == expected_count;

    output_sorted   = 1'b1;
    output_subset   = 1'b1;
    output_smallest = 1'b1;
    output_one_hot  = 1'b1;
    for (int unsigned p = 0; p < MAX_K; p++) begin
      if (4'(p) < mrg_list_count) begin
        if (p > 0 && key_of(mrg_list[p-1]) >= key_of(mrg_list[p])) begin
          output_sorted = 1'b0;
        end
        found = 1'b0;
        for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
          if (shadow_present[n] && shadow_entry[n] == mrg_list[p]) begin
            found = 1'b1;
          end
        end
        output_subset = output_subset && found;
        if (!$onehot({list_select_s1[p], group_select_s1[p]})) begin
          output_one_hot = 1'b0;
        end
      end
    end

    // Against the last kept entry, which is the largest one when the list is sorted
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      kept = 1'b0;
      smaller_than_kept = 1'b0;
      for (int unsigned p = 0; p < MAX_K; p++) begin
        if (4'(p) < mrg_list_count && mrg_list[p] == shadow_entry[n]) begin
          kept = 1'b1;
        end
        if (4'(p) + 4'd1 == mrg_list_count && key_of(shadow_entry[n]) < key_of(mrg_list[p])) begin
          smaller_than_kept = 1'b1;
        end
      end
      if (shadow_present[n] && !kept && smaller_than_kept) begin
        output_smallest = 1'b0;
      end
    end
  end

  output_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid == shadow_valid);
  output_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> mrg_tag == shadow_tag);
  output_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> output_count_ok);
  output_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> output_sorted);
  output_subset_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> output_subset);
  output_smallest_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> output_smallest);
  output_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> output_one_hot);

endmodule

bind lsd_merge lsd_merge_checker #(
    .TAG_W(TAG_W)
) merge_checker (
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
    .mrg_list_count(mrg_list_count),
    .list_select_s1(list_select_s1),
    .group_select_s1(group_select_s1)
);

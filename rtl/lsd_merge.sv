// Parallel merge of one sorted child group into a slot's sorted survivor list. The compare stage
// compares every list entry with every child on the key (PED, label) and registers the results
// with the entries. The merge stage turns the comparison bits into rank offsets and builds each
// output position with a one-hot select, so the new list is ready one cycle after the compare.
module lsd_merge
  import lsd_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          advance,
    input  logic                          cmp_valid,
    input  logic       [       TAG_W-1:0] cmp_tag,
    input  lsd_entry_t [       MAX_K-1:0] cmp_list,
    input  logic       [             3:0] cmp_list_count,
    input  logic                          cmp_first,
    input  lsd_entry_t [MAX_CHILDREN-1:0] cmp_group,
    input  logic       [             2:0] cmp_group_count,
    input  logic       [             3:0] cmp_k,
    output logic                          mrg_valid,
    output logic       [       TAG_W-1:0] mrg_tag,
    output lsd_entry_t [       MAX_K-1:0] mrg_list,
    output logic       [             3:0] mrg_list_count
);

  localparam int unsigned TOTAL_W = $clog2(MAX_K + MAX_CHILDREN + 1);
  localparam int unsigned LIST_SHIFT_W = $clog2(MAX_CHILDREN + 1);
  localparam int unsigned GROUP_SHIFT_W = $clog2(MAX_K + 1);

  // Compare stage
  logic [MAX_K-1:0] list_valid_s0;
  logic [MAX_CHILDREN-1:0] group_valid_s0;
  logic [MAX_K-1:0][MAX_CHILDREN-1:0] group_ahead_s0;
  logic [MAX_K-1:0][MAX_CHILDREN-1:0] list_ahead_s0;
  logic [TOTAL_W-1:0] total_s0;
  logic [3:0] count_s0;
  logic load_s0;

  always_comb begin
    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      group_valid_s0[j] = 3'(j) < cmp_group_count;
    end

    for (int unsigned i = 0; i < MAX_K; i++) begin
      list_valid_s0[i] = !cmp_first && (4'(i) < cmp_list_count);
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        logic group_less;
        group_less = {cmp_group[j].ped, cmp_group[j].label} < {cmp_list[i].ped, cmp_list[i].label};
        group_ahead_s0[i][j] = group_valid_s0[j] && group_less;
        list_ahead_s0[i][j] = list_valid_s0[i] && !group_less;
      end
    end

    total_s0 = (cmp_first ? TOTAL_W'(0) : TOTAL_W'(cmp_list_count)) + TOTAL_W'(cmp_group_count);
    count_s0 = (total_s0 > TOTAL_W'(cmp_k)) ? cmp_k : 4'(total_s0);
  end

  assign load_s0 = advance && cmp_valid;

  // Stage register
  logic valid_s1;
  logic [TAG_W-1:0] tag_s1;
  lsd_entry_t [MAX_K-1:0] list_s1;
  lsd_entry_t [MAX_CHILDREN-1:0] group_s1;
  logic [MAX_K-1:0] list_valid_s1;
  logic [MAX_CHILDREN-1:0] group_valid_s1;
  logic [MAX_K-1:0][MAX_CHILDREN-1:0] group_ahead_s1;
  logic [MAX_K-1:0][MAX_CHILDREN-1:0] list_ahead_s1;
  logic [3:0] count_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= cmp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0) begin
      tag_s1         <= cmp_tag;
      list_s1        <= cmp_list;
      group_s1       <= cmp_group;
      list_valid_s1  <= list_valid_s0;
      group_valid_s1 <= group_valid_s0;
      group_ahead_s1 <= group_ahead_s0;
      list_ahead_s1  <= list_ahead_s0;
      count_s1       <= count_s0;
    end
  end

  // Rank offsets
  logic [MAX_K-1:0][LIST_SHIFT_W-1:0] list_shift_s1;
  logic [MAX_CHILDREN-1:0][GROUP_SHIFT_W-1:0] group_shift_s1;

  always_comb begin
    for (int unsigned i = 0; i < MAX_K; i++) begin
      list_shift_s1[i] = '0;
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        list_shift_s1[i] = list_shift_s1[i] + LIST_SHIFT_W'(group_ahead_s1[i][j]);
      end
    end

    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      group_shift_s1[j] = '0;
      for (int unsigned i = 0; i < MAX_K; i++) begin
        group_shift_s1[j] = group_shift_s1[j] + GROUP_SHIFT_W'(list_ahead_s1[i][j]);
      end
    end
  end

  // One-hot selects
  // List entry i can only move down by up to MAX_CHILDREN places and child j only by up to
  // MAX_K places, so the loops leave out the positions an entry can never reach.
  logic [MAX_K-1:0][MAX_K-1:0] list_select_s1;
  logic [MAX_K-1:0][MAX_CHILDREN-1:0] group_select_s1;

  always_comb begin
    list_select_s1  = '0;
    group_select_s1 = '0;
    for (int unsigned position = 0; position < MAX_K; position++) begin
      for (int unsigned i = 0; i <= position; i++) begin
        if (position - i <= MAX_CHILDREN) begin
          list_select_s1[position][i] = list_valid_s1[i] &&
              (list_shift_s1[i] == LIST_SHIFT_W'(position - i));
        end
      end
      for (int unsigned j = 0; j < MAX_CHILDREN && j <= position; j++) begin
        group_select_s1[position][j] = group_valid_s1[j] &&
            (group_shift_s1[j] == GROUP_SHIFT_W'(position - j));
      end
    end
  end

  // Output mux
  always_comb begin
    mrg_list = '0;
    for (int unsigned position = 0; position < MAX_K; position++) begin
      for (int unsigned i = 0; i < MAX_K; i++) begin
        if (list_select_s1[position][i]) begin
          mrg_list[position] |= list_s1[i];
        end
      end
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        if (group_select_s1[position][j]) begin
          mrg_list[position] |= group_s1[j];
        end
      end
    end
  end

  assign mrg_valid      = valid_s1;
  assign mrg_tag        = tag_s1;
  assign mrg_list_count = count_s1;

endmodule

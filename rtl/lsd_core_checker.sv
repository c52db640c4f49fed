// Bound checker of lsd_core: list order and counts, PED growth, the parent schedule, the freeze
// and the start and store times of every vector
module lsd_core_checker
  import lsd_pkg::*;
(
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          advance,
    input logic                                                          flush,
    input logic                                                          phase,
    input logic                                                          ctx_valid,
    input logic                                                          ctx_slot,
    input logic           [NUM_SLOTS_PER_CORE-1:0]                       ctx_write_buffer,
    input logic           [NUM_SLOTS_PER_CORE-1:0][      1:0]            ctrl_busy,
    input logic           [NUM_SLOTS_PER_CORE-1:0]                       ctrl_active,
    input logic           [NUM_SLOTS_PER_CORE-1:0][      1:0]            ctrl_pending,
    input logic                                                          select_issue,
    input logic                                                          select_slot,
    input logic                                                          select_buffer,
    input logic           [                   3:0]                       select_level,
    input logic                                                          select_first_level,
    input logic                                                          select_last_level,
    input logic                                                          select_last_vector,
    input logic                                                          select_first_vector,
    input logic           [           LABEL_W-1:0]                       select_label,
    input logic           [                   3:0]                       select_rank,
    input logic           [                   2:0]                       select_nt,
    input lsd_mod_e                                                      select_modulation,
    input logic           [                   3:0]                       select_k,
    input lsd_entry_t     [NUM_SLOTS_PER_CORE-1:0][      1:0][MAX_K-1:0] root_list_q,
    input lsd_entry_t     [NUM_SLOTS_PER_CORE-1:0][MAX_K-1:0]            list_q,
    input logic           [NUM_SLOTS_PER_CORE-1:0][      3:0]            list_count_q,
    input lsd_entry_t     [NUM_SLOTS_PER_CORE-1:0][MAX_K-1:0]            frozen_q,
    input logic                                                          sel_valid,
    input logic                                                          add_valid,
    input logic                                                          add_slot,
    input logic                                                          add_first,
    input lsd_entry_t     [      MAX_CHILDREN-1:0]                       add_group,
    input logic           [                   2:0]                       add_group_count,
    input logic           [             PED_W-1:0]                       add_parent_ped,
    input logic                                                          mrg_live,
    input logic                                                          list_write,
    input logic                                                          mrg_slot,
    input logic           [                   3:0]                       mrg_k,
    input logic                                                          mrg_last_level,
    input lsd_entry_t     [             MAX_K-1:0]                       mrg_list,
    input logic           [                   3:0]                       mrg_list_count,
    input logic           [NUM_SLOTS_PER_CORE-1:0]                       store_pending,
    input lsd_cand_list_t [NUM_SLOTS_PER_CORE-1:0]                       cand_list
);

  localparam int unsigned SLOTS = NUM_SLOTS_PER_CORE;
  localparam int unsigned KEY_W = PED_W + LABEL_W;
  localparam int unsigned CYCLE_W = 32;

  // The residual b is not part of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(input lsd_entry_t entry);
    return {entry.ped, entry.label};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Advance cycles since reset
  logic [CYCLE_W-1:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else if (advance) cycle <= cycle + 1;
  end

  // Sorted lists and groups
  logic list_sorted;
  logic group_sorted;
  logic ped_grows;

  always_comb begin
    list_sorted  = 1'b1;
    group_sorted = 1'b1;
    ped_grows    = 1'b1;
    for (int unsigned i = 1; i < MAX_K; i++) begin
      if (4'(i) < mrg_list_count && key_of(mrg_list[i-1]) >= key_of(mrg_list[i])) begin
        list_sorted = 1'b0;
      end
    end
    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      if (j > 0 && 3'(j) < add_group_count && key_of(add_group[j-1]) >= key_of(add_group[j])) begin
        group_sorted = 1'b0;
      end
      if (3'(j) < add_group_count && add_group[j].ped < add_parent_ped) ped_grows = 1'b0;
    end
  end

  list_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> list_sorted);
  group_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> group_sorted);
  ped_grows_a :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> ped_grows);

  // List count against the children merged so far in the level
  logic merge_first;
  logic merge_slot;
  logic [2:0] merge_group_count;
  logic [SLOTS-1:0][5:0] children_seen;
  logic [5:0] children_now;
  logic [5:0] count_expected;

  always_ff @(posedge clk) begin
    if (advance && add_valid) begin
      merge_first <= add_first;
      merge_slot <= add_slot;
      merge_group_count <= add_group_count;
    end
  end

  always_comb begin
    children_now   = (merge_first ? 6'd0 : children_seen[merge_slot]) + 6'(merge_group_count);
    count_expected = (children_now < 6'(mrg_k)) ? children_now : 6'(mrg_k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) children_seen <= '0;
    else if (list_write) children_seen[merge_slot] <= children_now;
  end

  list_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> mrg_slot == merge_slot);
  list_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_write |-> 6'(mrg_list_count) == count_expected && mrg_list_count <= mrg_k);

  // Every survivor of a level issued exactly once at the next level
  logic [SLOTS-1:0][MAX_K-1:0][LABEL_W-1:0] issued_label;
  logic [SLOTS-1:0][3:0] issued_count;
  logic [SLOTS-1:0][3:0] frozen_count;
  logic issue_repeated;
  logic issue_incomplete;

  // Only the label of a source entry matters here
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    lsd_entry_t source;
    logic [3:0] expected;
    logic found;
    source = '0;
    found = 1'b0;
    issue_repeated = 1'b0;
    issue_incomplete = 1'b0;
    if (!select_first_level) begin
      for (int unsigned n = 0; n < MAX_K; n++) begin
        if (4'(n) < issued_count[select_slot] && issued_label[select_slot][n] == select_label) begin
          issue_repeated = 1'b1;
        end
      end
    end
    if (select_level == 4'd2) expected = 4'(root_size(select_modulation, 32'(select_k)));
    else expected = frozen_count[select_slot];
    if (select_last_level) begin
      if ((select_first_level ? 4'd1 : issued_count[select_slot] + 4'd1) != expected) begin
        issue_incomplete = 1'b1;
      end
      for (int unsigned r = 0; r < MAX_K; r++) begin
        if (select_level == 4'd2) source = root_list_q[select_slot][select_buffer][r];
        else source = frozen_q[select_slot][r];
        found = (source.label == select_label);
        for (int unsigned n = 0; n < MAX_K; n++) begin
          if (!select_first_level && 4'(n) < issued_count[select_slot] &&
              issued_label[select_slot][n] == source.label) begin
            found = 1'b1;
          end
        end
        if (4'(r) < expected && !found) issue_incomplete = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count <= '0;
      frozen_count <= '0;
    end else if (advance) begin
      if (select_issue) begin
        if (select_first_level) begin
          issued_count[select_slot] <= 4'd1;
          issued_label[select_slot][0] <= select_label;
        end else if (issued_count[select_slot] < 4'(MAX_K)) begin
          issued_count[select_slot] <= issued_count[select_slot] + 4'd1;
          issued_label[select_slot][issued_count[select_slot]] <= select_label;
        end
      end
      if (list_write && mrg_last_level) frozen_count[mrg_slot] <= mrg_list_count;
    end
  end

  issue_rank_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_issue |-> select_rank < 4'(MAX_K));
  issue_once_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && select_issue |-> !issue_repeated);
  issue_all_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && select_issue |-> !issue_incomplete);

  // Freeze
  frozen_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && !flush |=> $stable(
      list_q
  ) && $stable(
      list_count_q
  ) && $stable(
      frozen_q
  ) && $stable(
      root_list_q
  ) && $stable(
      cand_list
  ));
  frozen_control_a :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && !flush |=> $stable(
      ctrl_busy
  ) && $stable(
      ctrl_active
  ) && $stable(
      ctrl_pending
  ) && $stable(
      sel_valid
  ) && $stable(
      add_valid
  ) && $stable(
      mrg_live
  ) && $stable(
      store_pending
  ));

  // Contexts only into a free buffer
  context_buffer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && ctx_valid && !flush |-> ctrl_busy[ctx_slot] != 2'b11 &&
      !ctrl_busy[ctx_slot][ctx_write_buffer[ctx_slot]]);

  // Start and store times: first select at t + 12 plus the phase wait, last select at
  // s + 2P - 2 and the store write at the end of s + 2P + 4
  logic [SLOTS-1:0][1:0] start_armed;
  logic [SLOTS-1:0][1:0][CYCLE_W-1:0] start_cycle;
  logic [SLOTS-1:0][1:0] run_armed;
  logic [SLOTS-1:0][1:0][CYCLE_W-1:0] last_cycle;
  logic [SLOTS-1:0][1:0][CYCLE_W-1:0] store_cycle;
  logic [SLOTS-1:0] start_due;
  logic [SLOTS-1:0] store_due;
  logic start_on_time;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      start_due[s] = 1'b0;
      store_due[s] = 1'b0;
      for (int unsigned b = 0; b < 2; b++) begin
        if (start_armed[s][b] && start_cycle[s][b] == cycle) start_due[s] = 1'b1;
        if (run_armed[s][b] && store_cycle[s][b] == cycle) store_due[s] = 1'b1;
      end
    end
    start_on_time = start_armed[select_slot][select_buffer] &&
        start_cycle[select_slot][select_buffer] == cycle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_armed <= '0;
      run_armed   <= '0;
    end else if (flush) begin
      start_armed <= '0;
      run_armed   <= '0;
    end else if (advance) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (run_armed[s][b] && store_cycle[s][b] == cycle) run_armed[s][b] <= 1'b0;
        end
      end
      if (select_issue && select_first_vector) begin
        start_armed[select_slot][select_buffer] <= 1'b0;
        run_armed[select_slot][select_buffer] <= 1'b1;
        last_cycle[select_slot][select_buffer] <= cycle + 2 * calc_p(
            32'(select_nt), select_modulation, 32'(select_k)
        ) - 2;
        store_cycle[select_slot][select_buffer] <= cycle + 2 * calc_p(
            32'(select_nt), select_modulation, 32'(select_k)
        ) + 4;
      end
      if (ctx_valid) begin
        start_armed[ctx_slot][ctx_write_buffer[ctx_slot]] <= 1'b1;
        start_cycle[ctx_slot][ctx_write_buffer[ctx_slot]] <= cycle + 1 + T_ROOT +
            32'(phase == ctx_slot);
      end
    end
  end

  start_time_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && select_issue && select_first_vector |-> start_on_time);
  start_missed_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && start_due[select_slot] |-> select_issue && select_first_vector);
  last_time_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && select_issue && select_last_vector |->
      run_armed[select_slot][select_buffer] && last_cycle[select_slot][select_buffer] == cycle);
  store_time_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance |-> store_pending == store_due);

endmodule

bind lsd_core lsd_core_checker core_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance[CORE_LEAF_SLOTS]),
    .flush(flush),
    .phase(phase),
    .ctx_valid(ctx_valid),
    .ctx_slot(ctx_slot),
    .ctx_write_buffer(ctx_write_buffer),
    .ctrl_busy(ctrl_busy),
    .ctrl_active(ctrl_active),
    .ctrl_pending(ctrl_pending),
    .select_issue(select_issue),
    .select_slot(select_slot),
    .select_buffer(select_tag.buffer),
    .select_level(select_tag.level),
    .select_first_level(select_tag.first_level),
    .select_last_level(select_tag.last_level),
    .select_last_vector(select_tag.last_vector),
    .select_first_vector(select_tag.first_vector),
    .select_label(select_parent.label),
    .select_rank(ctrl_rank[select_slot]),
    .select_nt(select_nt),
    .select_modulation(ctrl_modulation[select_slot]),
    .select_k(select_tag.k),
    .root_list_q(root_list_q),
    .list_q(list_q),
    .list_count_q(list_count_q),
    .frozen_q(frozen_q),
    .sel_valid(sel_valid),
    .add_valid(add_valid),
    .add_slot(add_tag.slot),
    .add_first(add_tag.first_level),
    .add_group(add_group),
    .add_group_count(add_group_count),
    .add_parent_ped(add_parent_ped),
    .mrg_live(mrg_live),
    .list_write(list_write),
    .mrg_slot(mrg_tag.slot),
    .mrg_k(mrg_tag.k),
    .mrg_last_level(mrg_tag.last_level),
    .mrg_list(mrg_list),
    .mrg_list_count(mrg_list_count),
    .store_pending(store_pending),
    .cand_list(cand_list)
);

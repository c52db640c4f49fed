// Search core with two interleaved slots sharing one six-stage loop (select, slice, square, add,
// compare, merge). Slot 0 selects a parent when phase is low and slot 1 when it is high. Each
// slot has two context buffers with a root list each, so the next vector can start from the other
// buffer while the last groups of the previous one still merge. The finished list of a vector
// is copied into the slot's candidate store one cycle after its last merge.
module lsd_core
  import lsd_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic           [       CORE_LEAVES-1:0] advance,
    input  logic                                    flush,
    input  logic                                    phase,
    input  logic                                    ctx_valid,
    input  logic                                    ctx_slot,
    input  lsd_ctx_t                                ctx,
    output lsd_cand_list_t [NUM_SLOTS_PER_CORE-1:0] cand_list
);

  localparam int unsigned SLOTS = NUM_SLOTS_PER_CORE;
  localparam int unsigned RHO_ODD_W = 20;
  localparam int unsigned NUM_OFF = 6;
  localparam logic [1:0] SOURCE_ROOT = 2'd0;
  localparam logic [1:0] SOURCE_ACTIVE = 2'd1;

  typedef struct packed {
    logic       slot;
    logic       buffer;
    logic [3:0] level;
    logic       first_level;
    logic       last_level;
    logic       last_vector;
    logic       first_vector;
    logic [3:0] k;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  // Context buffer: the context and the negated imaginary parts of R'
  typedef struct packed {
    lsd_ctx_t                    ctx;
    logic [NUM_OFF-1:0][R_W-1:0] neg_im;
  } buffer_t;

  function automatic logic [R_W-1:0] negate_sat(input logic [R_W-1:0] value);
    if (value == {1'b1, {(R_W - 1) {1'b0}}}) return {1'b0, {(R_W - 1) {1'b1}}};
    return -value;
  endfunction

  // Real-valued R entry, row <= col, from the stored form
  function automatic logic [R_W-1:0] real_entry(input buffer_t buffer, input int unsigned row,
                                                input int unsigned col);
    int unsigned k;
    int unsigned j;
    int unsigned pair;
    k = row >> 1;
    j = col >> 1;
    if (row > col || k > j) return '0;
    if (k == j) return (row[0] == col[0]) ? buffer.ctx.r[k] : '0;
    pair = ((k * (7 - k)) >> 1) + (j - k - 1);
    if (row[0] == col[0]) return buffer.ctx.r[MAX_NT+2*pair];
    if (!row[0]) return buffer.neg_im[pair];
    return buffer.ctx.r[MAX_NT+2*pair+1];
  endfunction

  // Context buffers
  buffer_t [SLOTS-1:0][1:0] buffer_q;
  logic [SLOTS-1:0] ctx_write;
  logic [SLOTS-1:0] ctx_write_buffer;
  buffer_t ctx_entry;

  always_comb begin
    ctx_entry.ctx = ctx;
    for (int unsigned i = 0; i < NUM_OFF; i++) begin
      ctx_entry.neg_im[i] = negate_sat(ctx.r[MAX_NT+2*i+1]);
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ctx_write[s] = ctx_valid && (ctx_slot == 1'(s)) && !flush;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (advance[CORE_LEAF_SLOTS] && ctx_write[s]) buffer_q[s][ctx_write_buffer[s]] <= ctx_entry;
    end
  end

  // Root enumeration from the buffer written in the previous cycle
  logic root_start_valid;
  logic root_start_slot;
  logic root_start_buffer;
  lsd_ctx_t root_start_ctx;
  logic [2:0] root_start_nt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_start_valid <= 1'b0;
    else if (flush) root_start_valid <= 1'b0;
    else if (advance[CORE_LEAF_ROOT]) root_start_valid <= ctx_valid;
  end

  always_ff @(posedge clk) begin
    if (advance[CORE_LEAF_ROOT] && ctx_valid) begin
      root_start_slot   <= ctx_slot;
      root_start_buffer <= ctx_write_buffer[ctx_slot];
    end
  end

  assign root_start_ctx = buffer_q[root_start_slot][root_start_buffer].ctx;
  assign root_start_nt  = root_start_ctx.nt;

  logic [1:0] root_wr_valid;
  logic root_wr_slot;
  logic root_wr_buffer;
  logic [1:0][3:0] root_wr_rank;
  lsd_entry_t [1:0] root_wr_entry;

  lsd_root root (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance[CORE_LEAF_ROOT]),
      .flush(flush),
      .start_valid(root_start_valid),
      .start_slot(root_start_slot),
      .start_buffer(root_start_buffer),
      .start_modulation(root_start_ctx.modulation),
      .start_k(root_start_ctx.k),
      .start_z_top($signed(root_start_ctx.z[3'({root_start_nt, 1'b0}-4'd1)])),
      .start_z_next($signed(root_start_ctx.z[3'({root_start_nt, 1'b0}-4'd2)])),
      .start_rho($signed(root_start_ctx.r[root_start_nt-3'd1])),
      .root_wr_valid(root_wr_valid),
      .root_wr_slot(root_wr_slot),
      .root_wr_buffer(root_wr_buffer),
      .root_wr_rank(root_wr_rank),
      .root_wr_entry(root_wr_entry)
  );

  lsd_entry_t [SLOTS-1:0][1:0][MAX_K-1:0] root_list_q;

  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < 2; n++) begin
      if (advance[CORE_LEAF_ROOT] && root_wr_valid[n] && !flush) begin
        root_list_q[root_wr_slot][root_wr_buffer][root_wr_rank[n]] <= root_wr_entry[n];
      end
    end
  end

  // Slot lists
  lsd_entry_t [SLOTS-1:0][MAX_K-1:0] list_q;
  logic [SLOTS-1:0][3:0] list_count_q;
  lsd_entry_t [SLOTS-1:0][MAX_K-1:0] frozen_q;

  // Slot control
  logic [SLOTS-1:0] ctrl_issue;
  logic [SLOTS-1:0][1:0] ctrl_source;
  logic [SLOTS-1:0][3:0] ctrl_rank;
  logic [SLOTS-1:0] ctrl_buffer;
  logic [SLOTS-1:0] ctrl_first_level;
  logic [SLOTS-1:0] ctrl_last_level;
  logic [SLOTS-1:0] ctrl_last_vector;
  logic [SLOTS-1:0] ctrl_first_vector;
  logic [SLOTS-1:0][3:0] ctrl_level;
  logic [SLOTS-1:0][2:0] ctrl_nt;
  lsd_mod_e [SLOTS-1:0] ctrl_modulation;
  logic [SLOTS-1:0][3:0] ctrl_k;
  logic [SLOTS-1:0][2:0] ctrl_children;
  // Slot state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] ctrl_active;
  logic [SLOTS-1:0][1:0] ctrl_busy;
  logic [SLOTS-1:0][1:0] ctrl_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [1:0][2:0] buffer_nt;
    lsd_mod_e [1:0] buffer_modulation;
    logic [1:0][3:0] buffer_k;
    logic [1:0][LABEL_W-1:0] active_label;
    logic [MAX_K-1:0][LABEL_W-1:0] frozen_label;

    always_comb begin
      for (int unsigned b = 0; b < 2; b++) begin
        buffer_nt[b] = buffer_q[s][b].ctx.nt;
        buffer_modulation[b] = buffer_q[s][b].ctx.modulation;
        buffer_k[b] = buffer_q[s][b].ctx.k;
        active_label[b] = list_q[s][b].label;
      end
      for (int unsigned r = 0; r < MAX_K; r++) frozen_label[r] = frozen_q[s][r].label;
    end

    lsd_slot_ctrl #(
        .SLOT(1'(s))
    ) ctrl (
        .clk(clk),
        .rst_n(rst_n),
        .advance(advance[CORE_LEAF_SLOTS]),
        .flush(flush),
        .phase(phase),
        .ctx_write(ctx_write[s]),
        .ctx_write_buffer(ctx_write_buffer[s]),
        .buffer_nt(buffer_nt),
        .buffer_modulation(buffer_modulation),
        .buffer_k(buffer_k),
        .active_label(active_label),
        .frozen_label(frozen_label),
        .ctrl_issue(ctrl_issue[s]),
        .ctrl_source(ctrl_source[s]),
        .ctrl_rank(ctrl_rank[s]),
        .ctrl_buffer(ctrl_buffer[s]),
        .ctrl_first_level(ctrl_first_level[s]),
        .ctrl_last_level(ctrl_last_level[s]),
        .ctrl_last_vector(ctrl_last_vector[s]),
        .ctrl_first_vector(ctrl_first_vector[s]),
        .ctrl_level(ctrl_level[s]),
        .ctrl_nt(ctrl_nt[s]),
        .ctrl_modulation(ctrl_modulation[s]),
        .ctrl_k(ctrl_k[s]),
        .ctrl_children(ctrl_children[s]),
        .ctrl_active(ctrl_active[s]),
        .ctrl_busy(ctrl_busy[s]),
        .ctrl_pending(ctrl_pending[s])
    );
  end

  // Select: parent
  logic select_slot;
  logic select_issue;
  tag_t select_tag;
  logic [3:0] select_rank;
  lsd_entry_t select_parent;

  always_comb begin
    select_slot = phase;
    select_issue = ctrl_issue[select_slot] && !flush;
    select_tag.slot = select_slot;
    select_tag.buffer = ctrl_buffer[select_slot];
    select_tag.level = ctrl_level[select_slot];
    select_tag.first_level = ctrl_first_level[select_slot];
    select_tag.last_level = ctrl_last_level[select_slot];
    select_tag.last_vector = ctrl_last_vector[select_slot];
    select_tag.first_vector = ctrl_first_vector[select_slot];
    select_tag.k = ctrl_k[select_slot];

    // An issued rank is below K, and the clamp keeps the other cycles inside the lists too
    select_rank = (ctrl_rank[select_slot] < 4'(MAX_K)) ? ctrl_rank[select_slot] : '0;
    case (ctrl_source[select_slot])
      SOURCE_ROOT: select_parent = root_list_q[select_slot][ctrl_buffer[select_slot]][select_rank];
      SOURCE_ACTIVE: select_parent = list_q[select_slot][select_rank];
      default: select_parent = frozen_q[select_slot][select_rank];
    endcase
  end

  // Select: row values of the level
  buffer_t select_context;
  logic [2:0] select_nt;
  logic [3:0] select_level;
  logic [3:0] select_row;
  logic select_leaf;
  logic [MAX_LEVELS-1:0][MAX_LEVELS-1:0][R_W-1:0] select_real;
  logic [R_W-1:0] select_rho;
  logic [7:0][RHO_ODD_W-1:0] select_rho_odd;
  logic signed [Z_W-1:0] select_z_next;
  logic [MAX_LEVELS-2:0][R_W-1:0] select_coef;
  logic [R_W-1:0] select_coef_child;

  always_comb begin
    select_context = buffer_q[select_slot][ctrl_buffer[select_slot]];
    select_nt = ctrl_nt[select_slot];
    select_level = ctrl_level[select_slot];
    select_row = {select_nt, 1'b0} - select_level;
    select_leaf = (select_row == 4'd0);
    for (int unsigned row = 0; row < MAX_LEVELS; row++) begin
      for (int unsigned col = 0; col < MAX_LEVELS; col++) begin
        select_real[row][col] = real_entry(select_context, row, col);
      end
    end

    select_rho = select_context.ctx.r[select_row[2:1]];
    for (int unsigned i = 0; i < 8; i++) begin
      select_rho_odd[i] = RHO_ODD_W'(select_rho) * RHO_ODD_W'(2 * i + 1);
    end

    // Next row's values, indexed by the parent's levels 1..7
    select_z_next = '0;
    select_coef = '0;
    select_coef_child = '0;
    if (!select_leaf) begin
      select_z_next = $signed(select_context.ctx.z[select_row[2:0]-3'd1]);
      select_coef_child = select_real[select_row[2:0]-3'd1][select_row[2:0]];
      for (int unsigned p = 0; p < MAX_LEVELS - 1; p++) begin
        if (4'(p) + 4'd1 < select_level) begin
          select_coef[p] = select_real[select_row[2:0]-3'd1][3'({select_nt, 1'b0}-4'(p)-4'd1)];
        end
      end
    end
  end

  // Select register
  logic sel_valid;
  tag_t sel_tag;
  lsd_entry_t sel_parent;
  logic [3:0] sel_level;
  logic sel_leaf;
  lsd_mod_e sel_modulation;
  logic [2:0] sel_children;
  logic [7:0][RHO_ODD_W-1:0] sel_rho_odd;
  logic signed [Z_W-1:0] sel_z_next;
  logic [MAX_LEVELS-2:0][R_W-1:0] sel_coef;
  logic signed [R_W-1:0] sel_coef_child;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_valid <= 1'b0;
    else if (flush) sel_valid <= 1'b0;
    else if (advance[CORE_LEAF_METRIC]) sel_valid <= select_issue;
  end

  always_ff @(posedge clk) begin
    if (advance[CORE_LEAF_METRIC] && select_issue) begin
      sel_tag <= select_tag;
      sel_parent <= select_parent;
      sel_level <= select_level;
      sel_leaf <= select_leaf;
      sel_modulation <= ctrl_modulation[select_slot];
      sel_children <= ctrl_children[select_slot];
      sel_rho_odd <= select_rho_odd;
      sel_z_next <= select_z_next;
      sel_coef <= select_coef;
      sel_coef_child <= $signed(select_coef_child);
    end
  end

  // Slice, square and add
  logic add_valid;
  tag_t add_tag;
  lsd_entry_t [MAX_CHILDREN-1:0] add_group;
  logic [2:0] add_group_count;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PED_W-1:0] add_parent_ped;
  /* verilator lint_on UNUSEDSIGNAL */

  lsd_metric #(
      .TAG_W(TAG_W)
  ) metric (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance[CORE_LEAF_METRIC]),
      .flush(flush),
      .sel_valid(sel_valid),
      .sel_tag(sel_tag),
      .sel_parent(sel_parent),
      .sel_level(sel_level),
      .sel_leaf(sel_leaf),
      .sel_modulation(sel_modulation),
      .sel_children(sel_children),
      .sel_rho_odd(sel_rho_odd),
      .sel_z_next(sel_z_next),
      .sel_coef(sel_coef),
      .sel_coef_child(sel_coef_child),
      .add_valid(add_valid),
      .add_tag(add_tag),
      .add_group(add_group),
      .add_group_count(add_group_count),
      .add_parent_ped(add_parent_ped)
  );

  // Compare and merge
  logic mrg_valid;
  // The tag keeps the whole stage context, of which the list write needs only part
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t mrg_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  lsd_entry_t [MAX_K-1:0] mrg_list;
  logic [3:0] mrg_list_count;
  logic mrg_live;

  lsd_merge #(
      .TAG_W(TAG_W)
  ) merge (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance[CORE_LEAF_MERGE]),
      .cmp_valid(add_valid),
      .cmp_tag(add_tag),
      .cmp_list(list_q[add_tag.slot]),
      .cmp_list_count(list_count_q[add_tag.slot]),
      .cmp_first(add_tag.first_level),
      .cmp_group(add_group),
      .cmp_group_count(add_group_count),
      .cmp_k(add_tag.k),
      .mrg_valid(mrg_valid),
      .mrg_tag(mrg_tag),
      .mrg_list(mrg_list),
      .mrg_list_count(mrg_list_count)
  );

  // The merge unit has no flush, so a flush drops its group here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mrg_live <= 1'b0;
    else if (flush) mrg_live <= 1'b0;
    else if (advance[CORE_LEAF_MERGE]) mrg_live <= add_valid;
  end

  logic list_write;

  assign list_write = advance[CORE_LEAF_LISTS] && mrg_valid && mrg_live && !flush;

  always_ff @(posedge clk) begin
    if (list_write) begin
      list_q[mrg_tag.slot] <= mrg_list;
      list_count_q[mrg_tag.slot] <= mrg_list_count;
      if (mrg_tag.last_level && !mrg_tag.last_vector) frozen_q[mrg_tag.slot] <= mrg_list;
    end
  end

  // Candidate store
  logic [SLOTS-1:0] store_pending;
  logic [SLOTS-1:0] store_valid;
  logic [SLOTS-1:0][3:0] store_count;
  lsd_cand_t [SLOTS-1:0][MAX_K-1:0] store_cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_pending <= '0;
      store_valid   <= '0;
    end else if (flush) begin
      store_pending <= '0;
      store_valid   <= '0;
    end else if (advance[CORE_LEAF_STORE]) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        store_pending[s] <= list_write && mrg_tag.last_vector && (mrg_tag.slot == 1'(s));
        if (store_pending[s]) store_valid[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (advance[CORE_LEAF_STORE] && store_pending[s]) begin
        store_count[s] <= list_count_q[s];
        for (int unsigned r = 0; r < MAX_K; r++) begin
          store_cand[s][r].ped   <= list_q[s][r].ped;
          store_cand[s][r].label <= list_q[s][r].label;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      cand_list[s].valid = store_valid[s];
      cand_list[s].count = store_count[s];
      for (int unsigned r = 0; r < MAX_K; r++) cand_list[s].cand[r] = store_cand[s][r];
    end
  end

endmodule

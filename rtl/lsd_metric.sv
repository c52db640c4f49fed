// Slice, square and add stages of the search loop. From one parent it forms the child order and
// the residuals of the first C_l children, squares them with one registered multiply, and adds
// them to the parent PED. Alongside, it sums the parent's part of the next level's interference
// over the path and subtracts each child's own term to give the children's b.
module lsd_metric
  import lsd_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    advance,
    input  logic                                    flush,
    input  logic                                    sel_valid,
    input  logic        [       TAG_W-1:0]          sel_tag,
    input  lsd_entry_t                              sel_parent,
    input  logic        [             3:0]          sel_level,
    input  logic                                    sel_leaf,
    input  lsd_mod_e                                sel_modulation,
    input  logic        [             2:0]          sel_children,
    input  logic        [             7:0][   19:0] sel_rho_odd,
    input  logic signed [         Z_W-1:0]          sel_z_next,
    input  logic        [  MAX_LEVELS-2:0][R_W-1:0] sel_coef,
    input  logic signed [         R_W-1:0]          sel_coef_child,
    output logic                                    add_valid,
    output logic        [       TAG_W-1:0]          add_tag,
    output lsd_entry_t  [MAX_CHILDREN-1:0]          add_group,
    output logic        [             2:0]          add_group_count,
    output logic        [       PED_W-1:0]          add_parent_ped
);

  localparam int unsigned PATH = MAX_LEVELS - 1;
  localparam int unsigned PROD_W = R_W + SYM_W;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned SQ_W = 2 * E_W;

  typedef logic signed [SYM_W-1:0] symbol_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic symbol_t symbol_of(input logic [IDX_W-1:0] index, input lsd_mod_e modulation);
    return symbol_t'({1'b0, index, 1'b0}) - symbol_t'(pam_points(modulation) - 1);
  endfunction

  // Slice: child order
  // The loop expands at most four children, so the rest of the order stays unused here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0][IDX_W-1:0] order_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [3:0][E_W-1:0] order_e;

  lsd_child_order child_order (
      .order_b(sel_parent.b),
      .order_rho_odd(sel_rho_odd),
      .order_modulation(sel_modulation),
      .order_index(order_index),
      .order_e(order_e)
  );

  // Slice: path products and the first adder levels
  logic signed [PATH-1:0][PROD_W-1:0] path_product;
  sum_t path_sum_low;
  sum_t path_sum_high;

  always_comb begin
    for (int unsigned p = 0; p < PATH; p++) begin
      logic [IDX_W-1:0] index;
      index = sel_parent.label[LABEL_W-1-IDX_W*p-:IDX_W];
      path_product[p] =
          unsigned'(PROD_W'($signed(sel_coef[p])) * PROD_W'(symbol_of(index, sel_modulation)));
    end
    path_sum_low  = '0;
    path_sum_high = '0;
    for (int unsigned p = 0; p < PATH; p++) begin
      if (p < 4) path_sum_low = path_sum_low + sum_t'($signed(path_product[p]));
      else path_sum_high = path_sum_high + sum_t'($signed(path_product[p]));
    end
  end

  // Slice register
  logic slc_valid;
  logic [TAG_W-1:0] slc_tag;
  logic [PED_W-1:0] slc_parent_ped;
  logic [LABEL_W-1:0] slc_parent_label;
  logic [3:0] slc_level;
  logic slc_leaf;
  lsd_mod_e slc_modulation;
  logic [2:0] slc_children;
  logic [MAX_CHILDREN-1:0][IDX_W-1:0] slc_index;
  logic signed [MAX_CHILDREN-1:0][E_W-1:0] slc_e;
  logic signed [Z_W-1:0] slc_z_next;
  sum_t slc_path_sum_low;
  sum_t slc_path_sum_high;
  logic signed [R_W-1:0] slc_coef_child;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slc_valid <= 1'b0;
    else if (flush) slc_valid <= 1'b0;
    else if (advance) slc_valid <= sel_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && sel_valid) begin
      slc_tag <= sel_tag;
      slc_parent_ped <= sel_parent.ped;
      slc_parent_label <= sel_parent.label;
      slc_level <= sel_level;
      slc_leaf <= sel_leaf;
      slc_modulation <= sel_modulation;
      slc_children <= sel_children;
      slc_index <= order_index[MAX_CHILDREN-1:0];
      slc_e <= order_e;
      slc_z_next <= sel_z_next;
      slc_path_sum_low <= path_sum_low;
      slc_path_sum_high <= path_sum_high;
      slc_coef_child <= sel_coef_child;
    end
  end

  // Square: e^2, the parent part of b, child terms and labels
  logic [MAX_CHILDREN-1:0][SQ_W-1:0] square;
  sum_t parent_part;
  logic signed [MAX_CHILDREN-1:0][PROD_W-1:0] child_product;
  logic [MAX_CHILDREN-1:0][LABEL_W-1:0] child_label;

  always_comb begin
    for (int unsigned i = 0; i < MAX_CHILDREN; i++) begin
      square[i] = unsigned'(SQ_W'($signed(slc_e[i])) * SQ_W'($signed(slc_e[i])));
      child_product[i] =
          unsigned'(PROD_W'(slc_coef_child) * PROD_W'(symbol_of(slc_index[i], slc_modulation)));
      child_label[i] = slc_parent_label |
          (LABEL_W'(slc_index[i]) << (LABEL_W - IDX_W * 32'(slc_level)));
    end
    parent_part = sum_t'(slc_z_next) - slc_path_sum_low - slc_path_sum_high;
  end

  // Square register
  logic sqr_valid;
  logic [TAG_W-1:0] sqr_tag;
  logic [PED_W-1:0] sqr_parent_ped;
  logic sqr_leaf;
  logic [2:0] sqr_children;
  logic [MAX_CHILDREN-1:0][SQ_W-1:0] sqr_square;
  sum_t sqr_parent_part;
  logic signed [MAX_CHILDREN-1:0][PROD_W-1:0] sqr_child_product;
  logic [MAX_CHILDREN-1:0][LABEL_W-1:0] sqr_label;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sqr_valid <= 1'b0;
    else if (flush) sqr_valid <= 1'b0;
    else if (advance) sqr_valid <= slc_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && slc_valid) begin
      sqr_tag <= slc_tag;
      sqr_parent_ped <= slc_parent_ped;
      sqr_leaf <= slc_leaf;
      sqr_children <= slc_children;
      sqr_square <= square;
      sqr_parent_part <= parent_part;
      sqr_child_product <= child_product;
      sqr_label <= child_label;
    end
  end

  // Add: PED with a saturation guard, and b saturated to 17 bits
  localparam logic [PED_W:0] PED_LIMIT = {1'b0, {PED_W{1'b1}}};
  localparam int unsigned PED_SPLIT = 19;
  localparam int unsigned PED_HIGH_W = PED_W - PED_SPLIT;
  localparam sum_t B_HIGH = sum_t'(2 ** (B_W - 1) - 1);
  localparam sum_t B_LOW = -sum_t'(2 ** (B_W - 1));

  lsd_entry_t [MAX_CHILDREN-1:0] group;

  always_comb begin
    for (int unsigned i = 0; i < MAX_CHILDREN; i++) begin
      logic [PED_SPLIT:0] ped_low;
      logic [PED_HIGH_W:0] ped_high_carry0;
      logic [PED_HIGH_W:0] ped_high_carry1;
      logic [PED_W:0] ped_sum;
      sum_t b_full;

      // We form the PED sum as a carry select at bit PED_SPLIT. Written as one add, synthesis
      // built a ripple adder here that missed the clock in the full design.
      ped_low = {1'b0, sqr_parent_ped[PED_SPLIT-1:0]} + {1'b0, sqr_square[i][PED_SPLIT-1:0]};
      ped_high_carry0 = {1'b0, sqr_parent_ped[PED_W-1:PED_SPLIT]} +
          (PED_HIGH_W + 1)'(sqr_square[i][SQ_W-1:PED_SPLIT]);
      ped_high_carry1 = {1'b0, sqr_parent_ped[PED_W-1:PED_SPLIT]} +
          (PED_HIGH_W + 1)'(sqr_square[i][SQ_W-1:PED_SPLIT]) + 1'b1;
      ped_sum = {ped_low[PED_SPLIT] ? ped_high_carry1 : ped_high_carry0, ped_low[PED_SPLIT-1:0]};

      group[i].ped = (ped_sum > PED_LIMIT) ? PED_LIMIT[PED_W-1:0] : ped_sum[PED_W-1:0];
      group[i].label = sqr_label[i];
      b_full = sqr_parent_part - sum_t'($signed(sqr_child_product[i]));
      if (sqr_leaf) group[i].b = '0;
      else if (b_full > B_HIGH) group[i].b = B_HIGH[B_W-1:0];
      else if (b_full < B_LOW) group[i].b = B_LOW[B_W-1:0];
      else group[i].b = b_full[B_W-1:0];
    end
  end

  // Add register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) add_valid <= 1'b0;
    else if (flush) add_valid <= 1'b0;
    else if (advance) add_valid <= sqr_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && sqr_valid) begin
      add_tag <= sqr_tag;
      add_group <= group;
      add_group_count <= sqr_children;
      add_parent_ped <= sqr_parent_ped;
    end
  end

endmodule

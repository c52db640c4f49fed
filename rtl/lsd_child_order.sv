// Child order of one node: the nearest PAM point, then alternately above and below.
// Only the signs of residuals at the points and midpoints are used, never a magnitude compare.
// The even multiples of rho needed at the midpoints are shifts of the odd ones, so every
// residual is one add deep. Equal distances come out with the lower index first.
module lsd_child_order
  import lsd_pkg::*;
(
    input logic signed [B_W-1:0] order_b,
    input logic [7:0][19:0] order_rho_odd,  // rho * (2i + 1), i = 0..7, rho >= 0
    input lsd_mod_e order_modulation,
    output logic [15:0][IDX_W-1:0] order_index,  // [0] is the best child
    output logic signed [3:0][E_W-1:0] order_e  // residuals of order_index[0..3]
);

  localparam int unsigned RHO_W = 20;
  localparam int unsigned RES_W = RHO_W + 3;
  localparam int unsigned HALF = MAX_PAM >> 1;

  typedef logic signed [RES_W-1:0] residual_t;

  // Multiples of rho
  logic [HALF-1:0][RHO_W:0] rho_even;  // rho * 2q, q = 0..7

  always_comb begin
    rho_even[0] = '0;
    rho_even[1] = {order_rho_odd[0], 1'b0};
    rho_even[2] = {order_rho_odd[0][RHO_W-2:0], 2'b0};
    rho_even[3] = {order_rho_odd[1], 1'b0};
    rho_even[4] = {order_rho_odd[0][RHO_W-3:0], 3'b0};
    rho_even[5] = {order_rho_odd[2], 1'b0};
    rho_even[6] = {order_rho_odd[1][RHO_W-2:0], 2'b0};
    rho_even[7] = {order_rho_odd[3], 1'b0};
  end

  // Residuals at the points (+-(2i+1)) and signs at the midpoints (+-2q)
  residual_t [HALF-1:0] res_above;
  residual_t [HALF-1:0] res_below;
  logic      [HALF-1:0] mid_above_positive;
  logic      [HALF-1:0] mid_below_positive;

  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      res_above[i] = residual_t'(order_b) - residual_t'({1'b0, order_rho_odd[i]});
      res_below[i] = residual_t'(order_b) + residual_t'({1'b0, order_rho_odd[i]});
      mid_above_positive[i] = (residual_t'(order_b) - residual_t'({1'b0, rho_even[i]})) > 0;
      mid_below_positive[i] = (residual_t'(order_b) + residual_t'({1'b0, rho_even[i]})) > 0;
    end
  end

  // Points in PAM index order
  logic [4:0] points;
  logic [3:0] half_points;
  residual_t [MAX_PAM-1:0] point_res;

  always_comb begin
    points = 5'(pam_points(order_modulation));
    half_points = 4'(points >> 1);
    for (int unsigned x = 0; x < MAX_PAM; x++) begin
      point_res[x] = '0;
      if (x < 32'(points)) begin
        if (x >= 32'(half_points)) point_res[x] = res_above[3'(x-32'(half_points))];
        else point_res[x] = res_below[3'(32'(half_points)-1-x)];
      end
    end
  end

  // Nearest point and first step
  logic rho_zero;
  logic [IDX_W-1:0] nearest;
  logic step_up;

  always_comb begin
    rho_zero = (order_rho_odd[0] == '0);
    nearest  = '0;
    for (int unsigned q = 1; q < HALF; q++) begin
      if (q < 32'(half_points)) begin
        nearest = nearest + IDX_W'(mid_above_positive[q]) + IDX_W'(mid_below_positive[q]);
      end
    end
    nearest = nearest + IDX_W'(mid_above_positive[0]);
    step_up = point_res[nearest] > 0;

    // Equal residuals everywhere: plain index order
    if (rho_zero) begin
      nearest = '0;
      step_up = 1'b1;
    end
  end

  // Interleave both sides until one runs out
  logic [4:0] count_above;
  logic [4:0] count_below;
  logic [4:0] count_first;
  logic [4:0] count_second;
  logic [4:0] count_pairs;

  always_comb begin
    count_above = points - 5'd1 - 5'(nearest);
    count_below = 5'(nearest);
    count_first = step_up ? count_above : count_below;
    count_second = step_up ? count_below : count_above;
    count_pairs = (count_first < count_second) ? count_first : count_second;

    order_index[0] = nearest;
    for (int unsigned n = 1; n < MAX_PAM; n++) begin
      logic go_above;
      logic [IDX_W-1:0] offset;
      if (n <= 2 * 32'(count_pairs)) begin
        go_above = step_up ^ !n[0];
        offset   = IDX_W'((n + 1) >> 1);
      end else begin
        go_above = (count_above > count_below);
        offset   = IDX_W'(n - 32'(count_pairs));
      end
      if (n >= 32'(points)) order_index[n] = '0;
      else if (go_above) order_index[n] = nearest + offset;
      else order_index[n] = nearest - offset;
    end
  end

  // Residuals of the first four children
  always_comb begin
    for (int unsigned n = 0; n < 4; n++) begin
      order_e[n] = E_W'(unsigned'(point_res[order_index[n]]));
    end
  end

endmodule

// Root enumerator of one core. It orders the PAM points of the top level once per start with
// lsd_child_order, keeps the residuals of the S_1 = min(K, M) best points in a shift buffer and
// squares two of them per cycle, so rank pairs (0, 1), (2, 3), ... leave in cycles t + 4 to
// t + 3 + ceil(S_1 / 2) whatever the data. A start can follow every ceil(S_1 / 2) cycles because
// the buffer is free again by the time the next start reaches it.
module lsd_root
  import lsd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic                       flush,
    input  logic                       start_valid,
    input  logic                       start_slot,
    input  logic                       start_buffer,
    input  lsd_mod_e                   start_modulation,
    input  logic        [    3:0]      start_k,
    input  logic signed [Z_W-1:0]      start_z_top,
    input  logic signed [Z_W-1:0]      start_z_next,
    input  logic signed [R_W-1:0]      start_rho,
    output logic        [    1:0]      root_wr_valid,
    output logic                       root_wr_slot,
    output logic                       root_wr_buffer,
    output logic        [    1:0][3:0] root_wr_rank,
    output lsd_entry_t  [    1:0]      root_wr_entry
);

  localparam int unsigned RHO_ODD_W = 20;
  localparam int unsigned HALF = MAX_PAM / 2;
  localparam int unsigned RES_W = RHO_ODD_W + 2;

  typedef logic signed [RES_W-1:0] residual_t;

  // Stage 0: multiples of rho
  logic [HALF-1:0][RHO_ODD_W-1:0] rho_odd_s0;
  logic [4:0] points_s0;
  logic [3:0] size_s0;

  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      rho_odd_s0[i] = RHO_ODD_W'(unsigned'(start_rho)) * RHO_ODD_W'(2 * i + 1);
    end
    points_s0 = 5'(pam_points(start_modulation));
    size_s0   = (5'(start_k) < points_s0) ? start_k : 4'(points_s0);
  end

  logic valid_s1;
  logic slot_s1;
  logic buffer_s1;
  lsd_mod_e modulation_s1;
  logic [3:0] size_s1;
  logic signed [B_W-1:0] b_s1;
  logic signed [B_W-1:0] b_next_s1;
  logic [HALF-1:0][RHO_ODD_W-1:0] rho_odd_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= start_valid;
    end
  end

  // Rr[2Nt-2][2Nt-1] is minus the imaginary part of a diagonal entry of R', which is always zero,
  // so the level-2 residual b of every root node is z_real[2Nt-2] itself. B_W equals Z_W, so
  // no saturation is needed either.
  always_ff @(posedge clk) begin
    if (advance && start_valid) begin
      slot_s1       <= start_slot;
      buffer_s1     <= start_buffer;
      modulation_s1 <= start_modulation;
      size_s1       <= size_s0;
      b_s1          <= start_z_top;
      b_next_s1     <= start_z_next;
      rho_odd_s1    <= rho_odd_s0;
    end
  end

  // Stage 1: child order and point residuals
  // Only the first MAX_K places of the order can be among the S_1 best
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_PAM-1:0][IDX_W-1:0] order_index_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [3:0][E_W-1:0] order_e_s1;
  residual_t [MAX_PAM-1:0] point_res_s1;

  lsd_child_order child_order (
      .order_b(b_s1),
      .order_rho_odd(rho_odd_s1),
      .order_modulation(modulation_s1),
      .order_index(order_index_s1),
      .order_e(order_e_s1)
  );

  // Point x has symbol 2x - (M - 1), that is +(2i + 1) above the middle and -(2i + 1) below it
  always_comb begin
    logic [3:0] half_points;
    half_points = 4'(pam_points(modulation_s1) / 2);
    for (int unsigned x = 0; x < MAX_PAM; x++) begin
      point_res_s1[x] = '0;
      for (int unsigned i = 0; i < HALF; i++) begin
        if (4'(x) == half_points + 4'(i)) begin
          point_res_s1[x] = residual_t'(b_s1) - residual_t'({1'b0, rho_odd_s1[i]});
        end
        if (4'(x) + 4'(i) + 4'd1 == half_points) begin
          point_res_s1[x] = residual_t'(b_s1) + residual_t'({1'b0, rho_odd_s1[i]});
        end
      end
    end
  end

  logic valid_s2;
  logic slot_s2;
  logic buffer_s2;
  logic [3:0] size_s2;
  logic signed [B_W-1:0] b_next_s2;
  logic [MAX_K-1:0][IDX_W-1:0] index_s2;
  logic signed [3:0][E_W-1:0] order_e_s2;
  residual_t [MAX_PAM-1:0] point_res_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      slot_s2      <= slot_s1;
      buffer_s2    <= buffer_s1;
      size_s2      <= size_s1;
      b_next_s2    <= b_next_s1;
      index_s2     <= order_index_s1[MAX_K-1:0];
      order_e_s2   <= order_e_s1;
      point_res_s2 <= point_res_s1;
    end
  end

  // Stage 2: residual of every rank
  // The residual is exact in E_W bits for every legal R' (see the design document), so the
  // upper bits of the wide sum are dropped.
  logic [MAX_K-1:0][E_W-1:0] rank_e_s2;

  always_comb begin
    for (int unsigned n = 0; n < MAX_K; n++) begin
      if (n < 4) begin
        rank_e_s2[n] = order_e_s2[n];
      end else begin
        rank_e_s2[n] = E_W'(unsigned'(point_res_s2[index_s2[n]]));
      end
    end
  end

  // Shift buffer
  logic emit_active;
  logic [3:0] emit_left;
  logic [2:0] emit_pair;
  logic emit_slot;
  logic emit_buffer;
  logic signed [B_W-1:0] emit_b_next;
  logic [MAX_K-1:0][E_W-1:0] emit_e;
  logic [MAX_K-1:0][IDX_W-1:0] emit_index;
  logic emit_last;

  assign emit_last = emit_left <= 4'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active <= 1'b0;
    end else if (flush) begin
      emit_active <= 1'b0;
    end else if (advance) begin
      emit_active <= valid_s2 || (emit_active && !emit_last);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      emit_left   <= size_s2;
      emit_pair   <= '0;
      emit_slot   <= slot_s2;
      emit_buffer <= buffer_s2;
      emit_b_next <= b_next_s2;
      emit_e      <= rank_e_s2;
      emit_index  <= index_s2;
    end else if (advance && emit_active) begin
      emit_left <= emit_left - 4'd2;
      emit_pair <= emit_pair + 3'd1;
      for (int unsigned n = 0; n < MAX_K; n++) begin
        emit_e[n]     <= (n + 2 < MAX_K) ? emit_e[n+2] : '0;
        emit_index[n] <= (n + 2 < MAX_K) ? emit_index[n+2] : '0;
      end
    end
  end

  // Squares and write register
  lsd_entry_t [1:0] entry_s3;

  always_comb begin
    for (int unsigned n = 0; n < 2; n++) begin
      logic signed [2*E_W-1:0] square;
      square            = $signed(emit_e[n]) * $signed(emit_e[n]);
      entry_s3[n].ped   = PED_W'(unsigned'(square));
      entry_s3[n].label = {emit_index[n], {(LABEL_W - IDX_W) {1'b0}}};
      entry_s3[n].b     = emit_b_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_wr_valid <= '0;
    end else if (flush) begin
      root_wr_valid <= '0;
    end else if (advance) begin
      root_wr_valid <= {emit_active && emit_left >= 4'd2, emit_active};
    end
  end

  always_ff @(posedge clk) begin
    if (advance && emit_active) begin
      root_wr_slot    <= emit_slot;
      root_wr_buffer  <= emit_buffer;
      root_wr_rank[0] <= {emit_pair, 1'b0};
      root_wr_rank[1] <= {emit_pair, 1'b1};
      root_wr_entry   <= entry_s3;
    end
  end

endmodule

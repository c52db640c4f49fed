// Issue control of one search slot. It owns the slot's two context buffers (which one takes the
// next context, which are busy), starts a vector in the first slot cycle at least 12 cycles after
// its context arrived, and then walks the fixed parent schedule: the root list in rank order for
// level 2, and for every later level the early issues of partial-sort-bypass followed by the
// frozen list in rank order, skipping the labels of the early parents.
module lsd_slot_ctrl
  import lsd_pkg::*;
#(
    parameter logic SLOT = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              advance,
    input  logic                              flush,
    input  logic                              phase,
    input  logic                              ctx_write,
    output logic                              ctx_write_buffer,
    input  logic     [      1:0][        2:0] buffer_nt,
    input  lsd_mod_e [      1:0]              buffer_modulation,
    input  logic     [      1:0][        3:0] buffer_k,
    input  logic     [      1:0][LABEL_W-1:0] active_label,
    input  logic     [MAX_K-1:0][LABEL_W-1:0] frozen_label,
    output logic                              ctrl_issue,
    output logic     [      1:0]              ctrl_source,
    output logic     [      3:0]              ctrl_rank,
    output logic                              ctrl_buffer,
    output logic                              ctrl_first_level,
    output logic                              ctrl_last_level,
    output logic                              ctrl_last_vector,
    output logic                              ctrl_first_vector,
    output logic     [      3:0]              ctrl_level,
    output logic     [      2:0]              ctrl_nt,
    output lsd_mod_e                          ctrl_modulation,
    output logic     [      3:0]              ctrl_k,
    output logic     [      2:0]              ctrl_children,
    output logic                              ctrl_active,
    output logic     [      1:0]              ctrl_busy,
    output logic     [      1:0]              ctrl_pending
);

  localparam logic [1:0] SOURCE_ROOT = 2'd0;
  localparam logic [1:0] SOURCE_ACTIVE = 2'd1;
  localparam logic [1:0] SOURCE_FROZEN = 2'd2;
  localparam logic [3:0] START_WAIT = 4'(T_ROOT - 1);

  typedef enum logic [1:0] {
    MODE_ROOT,
    MODE_EARLY1,
    MODE_EARLY2,
    MODE_FROZEN
  } mode_e;

  // Context buffers
  logic write_buffer_q;
  logic [1:0] busy_q;
  logic [1:0] pending_q;
  logic [1:0][3:0] wait_q;

  // Running vector
  logic active_q;
  logic buffer_q;
  logic [2:0] nt_q;
  lsd_mod_e modulation_q;
  logic [3:0] k_q;
  logic [3:0] level_q;
  mode_e mode_q;
  logic [3:0] issued_q;
  logic [3:0] parents_q;
  logic early1_enable_q;
  logic early2_enable_q;
  logic [1:0] early_valid_q;
  logic [1:0][LABEL_W-1:0] early_label_q;
  logic [3:0] pointer_q;

  // Start of the next vector, one cycle ahead of its first slot cycle
  logic slot_next;
  logic [1:0] start_ready;
  logic start;
  logic start_buffer;

  always_comb begin
    slot_next = (phase != SLOT);
    for (int unsigned b = 0; b < 2; b++) begin
      start_ready[b] = pending_q[b] && (wait_q[b] >= START_WAIT);
    end
    start = slot_next && !active_q && (|start_ready);
    start_buffer = !start_ready[0];
  end

  // Level sizes
  logic [2:0] children;
  logic [3:0] points_capped;
  logic [5:0] size_full;
  logic [3:0] size;
  logic [3:0] root_parents;
  logic early1_next;
  logic early2_next;

  always_comb begin
    children = 3'(child_count(modulation_q, 2));
    size_full = 6'(parents_q) * 6'(children);
    size = (size_full > 6'(k_q)) ? k_q : 4'(size_full);
    early1_next = 5'(size) >= 5'd1 + 5'(2 * children);
    early2_next = 5'(size) >= 5'(early1_next) + 5'd1 + 5'(children);
    points_capped = 4'(min_u(pam_points(buffer_modulation[start_buffer]), MAX_K));
    root_parents = (buffer_k[start_buffer] < points_capped) ? buffer_k[start_buffer] :
        points_capped;
  end

  // Frozen list pick, skipping early parents
  logic [MAX_K-1:0] frozen_skip;
  logic [MAX_K-1:0] frozen_open;
  logic [3:0] frozen_rank;
  logic frozen_found;

  always_comb begin
    for (int unsigned r = 0; r < MAX_K; r++) begin
      frozen_skip[r] = (early_valid_q[0] && frozen_label[r] == early_label_q[0]) ||
          (early_valid_q[1] && frozen_label[r] == early_label_q[1]);
      frozen_open[r] = (4'(r) >= pointer_q) && !frozen_skip[r];
    end
    frozen_rank  = '0;
    frozen_found = 1'b0;
    for (int r = MAX_K - 1; r >= 0; r--) begin
      if (frozen_open[r]) begin
        frozen_rank  = 4'(unsigned'(r));
        frozen_found = 1'b1;
      end
    end
  end

  // Issue of this slot cycle
  logic slot_cycle;
  logic second_pick;

  always_comb begin
    slot_cycle  = (phase == SLOT) && active_q;
    second_pick = early_valid_q[0] && (active_label[0] == early_label_q[0]);
    ctrl_issue  = 1'b0;
    ctrl_source = SOURCE_ROOT;
    ctrl_rank   = issued_q;
    case (mode_q)
      MODE_ROOT: begin
        ctrl_issue = slot_cycle;
      end
      MODE_EARLY1: begin
        ctrl_issue  = slot_cycle && early1_enable_q;
        ctrl_source = SOURCE_ACTIVE;
        ctrl_rank   = 4'd0;
      end
      MODE_EARLY2: begin
        ctrl_issue  = slot_cycle && early2_enable_q;
        ctrl_source = SOURCE_ACTIVE;
        ctrl_rank   = second_pick ? 4'd1 : 4'd0;
      end
      default: begin
        ctrl_issue  = slot_cycle && frozen_found;
        ctrl_source = SOURCE_FROZEN;
        ctrl_rank   = frozen_rank;
      end
    endcase
    ctrl_buffer = buffer_q;
    ctrl_first_level = (issued_q == 4'd0);
    ctrl_last_level = (issued_q == parents_q - 4'd1);
    ctrl_last_vector = ctrl_last_level && (level_q == {nt_q, 1'b0});
    ctrl_first_vector = ctrl_first_level && (mode_q == MODE_ROOT);
    ctrl_level = level_q;
    ctrl_nt = nt_q;
    ctrl_modulation = modulation_q;
    ctrl_k = k_q;
    ctrl_children = children;
    ctrl_active = active_q;
    ctrl_busy = busy_q;
    ctrl_pending = pending_q;
    ctx_write_buffer = write_buffer_q;
  end

  // Buffer bookkeeping
  logic finish;

  assign finish = ctrl_issue && ctrl_last_vector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer_q <= 1'b0;
      busy_q <= '0;
      pending_q <= '0;
      wait_q <= '0;
    end else if (flush) begin
      write_buffer_q <= 1'b0;
      busy_q <= '0;
      pending_q <= '0;
      wait_q <= '0;
    end else if (advance) begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (pending_q[b] && wait_q[b] != 4'hf) wait_q[b] <= wait_q[b] + 4'd1;
      end
      if (start) pending_q[start_buffer] <= 1'b0;
      if (finish) busy_q[buffer_q] <= 1'b0;
      if (ctx_write) begin
        write_buffer_q <= !write_buffer_q;
        busy_q[write_buffer_q] <= 1'b1;
        pending_q[write_buffer_q] <= 1'b1;
        wait_q[write_buffer_q] <= '0;
      end
    end
  end

  // Parent schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      buffer_q <= 1'b0;
      nt_q <= 3'd1;
      modulation_q <= MOD_QPSK;
      k_q <= 4'(MIN_K);
      level_q <= 4'd2;
      mode_q <= MODE_ROOT;
      issued_q <= '0;
      parents_q <= 4'd1;
      early1_enable_q <= 1'b0;
      early2_enable_q <= 1'b0;
      early_valid_q <= '0;
      pointer_q <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
      early_valid_q <= '0;
    end else if (advance) begin
      if (start) begin
        active_q <= 1'b1;
        buffer_q <= start_buffer;
        nt_q <= buffer_nt[start_buffer];
        modulation_q <= buffer_modulation[start_buffer];
        k_q <= buffer_k[start_buffer];
        level_q <= 4'd2;
        mode_q <= MODE_ROOT;
        issued_q <= '0;
        parents_q <= root_parents;
        early_valid_q <= '0;
        pointer_q <= '0;
      end else if (slot_cycle) begin
        if (ctrl_issue) issued_q <= issued_q + 4'd1;
        case (mode_q)
          MODE_EARLY1: mode_q <= MODE_EARLY2;
          MODE_EARLY2: mode_q <= MODE_FROZEN;
          default: ;
        endcase
        if (mode_q == MODE_EARLY1 && ctrl_issue) early_valid_q[0] <= 1'b1;
        if (mode_q == MODE_EARLY2 && ctrl_issue) early_valid_q[1] <= 1'b1;
        if (mode_q == MODE_FROZEN && ctrl_issue) pointer_q <= frozen_rank + 4'd1;
        if (ctrl_issue && ctrl_last_level) begin
          if (ctrl_last_vector) begin
            active_q <= 1'b0;
          end else begin
            level_q <= level_q + 4'd1;
            mode_q <= MODE_EARLY1;
            issued_q <= '0;
            parents_q <= size;
            early1_enable_q <= early1_next;
            early2_enable_q <= early2_next;
            early_valid_q <= '0;
            pointer_q <= '0;
          end
        end
      end
    end
  end

  // Early parent labels, qualified by early_valid_q
  always_ff @(posedge clk) begin
    if (advance && slot_cycle && ctrl_issue) begin
      if (mode_q == MODE_EARLY1) early_label_q[0] <= active_label[0];
      if (mode_q == MODE_EARLY2)
        early_label_q[1] <= second_pick ? active_label[1] : active_label[0];
    end
  end

endmodule

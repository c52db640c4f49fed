// Bound checker of lsd_root: start spacing, one write per rank, key order and completion by t + 11
module lsd_root_checker
  import lsd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       advance,
    input logic                       flush,
    input logic                       start_valid,
    input logic                       start_slot,
    input logic                       start_buffer,
    input lsd_mod_e                   start_modulation,
    input logic        [    3:0]      start_k,
    input logic signed [Z_W-1:0]      start_z_top,
    input logic signed [Z_W-1:0]      start_z_next,
    input logic signed [R_W-1:0]      start_rho,
    input logic        [    1:0]      root_wr_valid,
    input logic                       root_wr_slot,
    input logic                       root_wr_buffer,
    input logic        [    1:0][3:0] root_wr_rank,
    input lsd_entry_t  [    1:0]      root_wr_entry
);

  localparam int unsigned LAST_AGE = 11;
  localparam int unsigned KEY_W = PED_W + LABEL_W;
  localparam int E_LIMIT = 2 ** (E_W - 1);

  function automatic logic [MAX_K-1:0] full_mask(input logic [3:0] size);
    return ~({MAX_K{1'b1}} << size);
  endfunction

  typedef struct {
    logic valid;
    logic [3:0] size;
    logic slot;
    logic buffer;
    logic signed [B_W-1:0] b_next;
    logic [MAX_K-1:0] written;
    logic [MAX_K-1:0][KEY_W-1:0] key;
  } start_t;

  // Start rules
  logic [3:0] start_size;
  logic [3:0] last_size;
  logic [3:0] since_start;
  logic seen_start;
  logic start_spacing_ok;
  logic start_values_ok;

  always_comb begin
    int e_low;
    int e_high;
    logic [4:0] points;
    points = 5'(pam_points(start_modulation));
    start_size = (5'(start_k) < points) ? start_k : 4'(points);
    start_spacing_ok = !seen_start || (5'(since_start) >= (5'(last_size) + 5'd1) / 5'd2);
    e_low = int'(start_z_top) - int'(start_rho) * (int'(points) - 1);
    e_high = int'(start_z_top) + int'(start_rho) * (int'(points) - 1);
    start_values_ok = start_k >= 4'(MIN_K) && start_k <= 4'(MAX_K) && start_rho >= 0 &&
        e_low >= -E_LIMIT && e_high < E_LIMIT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_start  <= 1'b0;
      since_start <= '0;
      last_size   <= '0;
    end else if (flush) begin
      seen_start <= 1'b0;
    end else if (advance) begin
      if (start_valid) begin
        seen_start  <= 1'b1;
        since_start <= 4'd1;
        last_size   <= start_size;
      end else if (since_start != 4'hf) begin
        since_start <= since_start + 4'd1;
      end
    end
  end

  start_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      advance && start_valid |-> start_spacing_ok);
  start_values_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) start_valid |-> start_values_ok);

  // Starts in flight by age
  start_t history[1:LAST_AGE];
  start_t updated[1:LAST_AGE];
  logic write_orphan;
  logic write_rank_bad;
  logic write_twice;
  logic write_tag_bad;
  logic write_node_bad;
  logic list_unsorted;
  logic list_late;

  always_comb begin
    int unsigned owner;
    updated = history;
    write_orphan = 1'b0;
    write_rank_bad = 1'b0;
    write_twice = 1'b0;
    write_tag_bad = 1'b0;
    write_node_bad = 1'b0;
    list_unsorted = 1'b0;
    list_late = 1'b0;

    // Writes go to the oldest start whose list is not complete
    owner = 0;
    for (int unsigned age = 1; age <= LAST_AGE; age++) begin
      if (history[age].valid && history[age].written != full_mask(history[age].size)) begin
        owner = age;
      end
    end

    for (int unsigned n = 0; n < 2; n++) begin
      if (root_wr_valid[n]) begin
        if (owner == 0) begin
          write_orphan = 1'b1;
        end else begin
          if (root_wr_rank[n] >= updated[owner].size) begin
            write_rank_bad = 1'b1;
          end else begin
            if (updated[owner].written[root_wr_rank[n]]) write_twice = 1'b1;
            updated[owner].written[root_wr_rank[n]] = 1'b1;
            updated[owner].key[root_wr_rank[n]] = {root_wr_entry[n].ped, root_wr_entry[n].label};
          end
          if (root_wr_slot != updated[owner].slot || root_wr_buffer != updated[owner].buffer) begin
            write_tag_bad = 1'b1;
          end
          if (root_wr_entry[n].b != updated[owner].b_next ||
              root_wr_entry[n].label[LABEL_W-IDX_W-1:0] != '0) begin
            write_node_bad = 1'b1;
          end
        end
      end
    end

    for (int unsigned age = 1; age <= LAST_AGE; age++) begin
      if (updated[age].valid && updated[age].written == full_mask(updated[age].size)) begin
        for (int unsigned r = 1; r < MAX_K; r++) begin
          if (r < 32'(updated[age].size) && updated[age].key[r-1] >= updated[age].key[r]) begin
            list_unsorted = 1'b1;
          end
        end
      end
    end
    if (updated[LAST_AGE].valid && updated[LAST_AGE].written != full_mask(
            updated[LAST_AGE].size
        )) begin
      list_late = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned age = 1; age <= LAST_AGE; age++) history[age].valid <= 1'b0;
    end else if (flush) begin
      for (int unsigned age = 1; age <= LAST_AGE; age++) history[age].valid <= 1'b0;
    end else if (advance) begin
      history[1].valid   <= start_valid;
      history[1].size    <= start_size;
      history[1].slot    <= start_slot;
      history[1].buffer  <= start_buffer;
      history[1].b_next  <= start_z_next;
      history[1].written <= '0;
      history[1].key     <= '0;
      for (int unsigned age = 2; age <= LAST_AGE; age++) history[age] <= updated[age-1];
    end
  end

  write_orphan_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !write_orphan);
  write_rank_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !write_rank_bad);
  write_once_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !write_twice);
  write_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !write_tag_bad);
  write_node_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !write_node_bad);
  list_sorted_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !list_unsorted);
  list_on_time_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) advance |-> !list_late);

endmodule

bind lsd_root lsd_root_checker root_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .flush(flush),
    .start_valid(start_valid),
    .start_slot(start_slot),
    .start_buffer(start_buffer),
    .start_modulation(start_modulation),
    .start_k(start_k),
    .start_z_top(start_z_top),
    .start_z_next(start_z_next),
    .start_rho(start_rho),
    .root_wr_valid(root_wr_valid),
    .root_wr_slot(root_wr_slot),
    .root_wr_buffer(root_wr_buffer),
    .root_wr_rank(root_wr_rank),
    .root_wr_entry(root_wr_entry)
);

// Freeze: while advance is low every register of the dispatcher holds its value. The dispatcher's
// leaves come from the distribution tree, whose lead is free.
module lsd_freeze_formal
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     advance_lead,
    input logic                                                     flush,
    input logic                                                     s_axis_vec_tvalid,
    input logic            [ AXIS_IN_W-1:0]                         s_axis_vec_tdata,
    input logic            [VEC_USER_W-1:0]                         s_axis_vec_tuser,
    input logic                                                     s_axis_vec_tlast,
    input logic                                                     vec_bank_ok,
    input logic                                                     vec_bank,
    input lsd_cfg_t                                                 vec_cfg,
    input lsd_cfg_t                                                 vec_cfg_next,
    input lsd_chan_entry_t                                          store_entry,
    input logic                                                     store_loaded,
    input logic                                                     rot_out_valid,
    input lsd_ctx_t                                                 rot_out_ctx,
    input lsd_cand_list_t  [ NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list
);

  localparam int unsigned QUEUE_DEPTH = 4 * NUM_CORES + 8;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb assume (cfg_legal(vec_cfg));

  // Distribution tree
  logic [NUM_CORES-1:0][CORE_LEAVES-1:0] core_advance;
  logic [DISPATCH_LEAVES-1:0] dispatch_advance;
  logic [STORE_LEAVES-1:0] store_advance;
  logic [ROTATE_LEAVES-1:0] rotate_advance;
  logic [BACKEND_LEAVES-1:0] backend_advance;
  logic [OUTBUF_LEAVES-1:0] outbuf_advance;
  logic advance;

  lsd_advance_tree #(
      .NUM_CORES(NUM_CORES)
  ) tree (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance_lead    (advance_lead),
      .core_advance    (core_advance),
      .dispatch_advance(dispatch_advance),
      .store_advance   (store_advance),
      .rotate_advance  (rotate_advance),
      .backend_advance (backend_advance),
      .outbuf_advance  (outbuf_advance)
  );

  assign advance = dispatch_advance[DISPATCH_LEAF_ACCEPT];

  // Every leaf is the lead of ADVANCE_LEAD cycles ago
  logic [ADVANCE_LEAD-1:0] lead_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lead_history_q <= '1;
    else lead_history_q <= {lead_history_q[ADVANCE_LEAD-2:0], advance_lead};
  end

  localparam int unsigned NUM_LEAVES = NUM_CORES * CORE_LEAVES + DISPATCH_LEAVES + STORE_LEAVES +
      ROTATE_LEAVES + BACKEND_LEAVES + OUTBUF_LEAVES;

  logic [NUM_LEAVES-1:0] leaves;

  assign leaves = {
    core_advance, dispatch_advance, store_advance, rotate_advance, backend_advance, outbuf_advance
  };

  leaves_equal_a :
  assert property (@(posedge clk) !rst_n || (leaves == '0) || (leaves == '1));

  leaves_delay_a :
  assert property (@(posedge clk) !rst_n || (leaves == {NUM_LEAVES{lead_history_q[ADVANCE_LEAD-1]}}));

  // Lemma for the induction: the unit level holds the lead of the previous cycle
  logic [NUM_CORES+4:0] unit_copies;

  assign unit_copies = {
    tree.core_unit_q,
    tree.dispatch_unit_q,
    tree.store_unit_q,
    tree.rotate_unit_q,
    tree.backend_unit_q,
    tree.outbuf_unit_q
  };

  units_delay_a :
  assert property (@(posedge clk) !rst_n || (unit_copies == {(NUM_CORES + 5) {lead_history_q[0]}}));

  logic s_axis_vec_tready;
  logic vec_accept;
  logic vec_first;
  logic vec_last;
  logic vec_bank_release;
  logic vec_release_bank;
  logic err_unloaded;
  logic phase;
  logic store_rd_valid;
  logic store_rd_bank;
  logic [SUB_W-1:0] store_rd_subcarrier;
  logic rot_in_valid;
  logic [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh;
  logic [NUM_R-1:0][R_W-1:0] rot_in_r;
  lsd_iq_t [MAX_NR-1:0] rot_in_y;
  logic [2:0] rot_in_nt;
  logic [2:0] rot_in_nr;
  lsd_mod_e rot_in_modulation;
  logic [3:0] rot_in_k;
  logic [NUM_CORES-1:0] core_ctx_valid;
  logic core_ctx_slot;
  lsd_ctx_t core_ctx;
  logic be_valid;
  lsd_cand_list_t be_list;
  lsd_side_t be_side;

  lsd_dispatch #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(64)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (dispatch_advance),
      .flush              (flush),
      .s_axis_vec_tvalid  (s_axis_vec_tvalid),
      .s_axis_vec_tready  (s_axis_vec_tready),
      .s_axis_vec_tdata   (s_axis_vec_tdata),
      .s_axis_vec_tuser   (s_axis_vec_tuser),
      .s_axis_vec_tlast   (s_axis_vec_tlast),
      .vec_bank_ok        (vec_bank_ok),
      .vec_bank           (vec_bank),
      .vec_cfg            (vec_cfg),
      .vec_cfg_next       (vec_cfg_next),
      .vec_accept         (vec_accept),
      .vec_first          (vec_first),
      .vec_last           (vec_last),
      .vec_bank_release   (vec_bank_release),
      .vec_release_bank   (vec_release_bank),
      .err_unloaded       (err_unloaded),
      .phase              (phase),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded),
      .rot_in_valid       (rot_in_valid),
      .rot_in_qh          (rot_in_qh),
      .rot_in_r           (rot_in_r),
      .rot_in_y           (rot_in_y),
      .rot_in_nt          (rot_in_nt),
      .rot_in_nr          (rot_in_nr),
      .rot_in_modulation  (rot_in_modulation),
      .rot_in_k           (rot_in_k),
      .rot_out_valid      (rot_out_valid),
      .rot_out_ctx        (rot_out_ctx),
      .core_ctx_valid     (core_ctx_valid),
      .core_ctx_slot      (core_ctx_slot),
      .core_ctx           (core_ctx),
      .cand_list          (cand_list),
      .be_valid           (be_valid),
      .be_list            (be_list),
      .be_side            (be_side)
  );

  // Every register of the vector path in the dispatcher, the queue included
  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned PATH_W = 4096;

  typedef logic [CORE_W+10+$bits(lsd_side_t)-1:0] entry_bits_t;

  entry_bits_t [QUEUE_DEPTH-1:0] queue;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) queue[i] = dut.queue_q[i];
  end

  logic [$bits(queue)+PATH_W-1:0] path;

  assign path[PATH_W-1:0] = PATH_W'({
    queue,
    dut.time_q,
    dut.ii_left_q,
    dut.beat_left_q,
    dut.slot_left_q,
    dut.root_left_q,
    dut.core_q,
    dut.slot_q,
    dut.first_q,
    dut.stage_valid_q,
    dut.stage_q,
    dut.tag_q,
    dut.tag_wr_q,
    dut.tag_rd_q,
    dut.ctx_valid_q,
    dut.ctx_slot_q,
    dut.ctx_q,
    dut.queue_wr_q,
    dut.queue_rd_q,
    dut.queue_count_q,
    dut.be_valid_q,
    dut.be_list_q,
    dut.be_side_q,
    dut.release_bank_q
  });
  assign path[$bits(path)-1:PATH_W] = queue;

  logic frozen_q;
  logic [$bits(path)-1:0] path_q;

  always_ff @(posedge clk) begin
    frozen_q <= rst_n && !advance && !flush;
    path_q   <= path;
  end

  frozen_a :
  assert property (@(posedge clk) !rst_n || !frozen_q || (path == path_q));

  // The handshake and the events wait for advance too
  no_accept_a :
  assert property (@(posedge clk) !rst_n || advance || (flush ? !vec_accept : !s_axis_vec_tready));

  no_event_a :
  assert property (@(posedge clk) !rst_n || !frozen_q || !(vec_bank_release || err_unloaded));

endmodule

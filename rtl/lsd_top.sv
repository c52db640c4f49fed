// Llandeilo-SD soft-output K-best MIMO detector.
// The channel path takes matrices from the job interface through the QR unit into one bank of
// the channel store. The vector path takes each vector through the dispatcher, the store read,
// the rotation unit, a search core and the back end to the output buffer, on a fixed schedule
// that every register follows through one advance enable. The output buffer decides advance two
// cycles ahead, and a registered tree brings it to the units.
module lsd_top
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 8,
    parameter int unsigned STORE_DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Channel rows
    input  logic                   s_axis_chan_tvalid,
    output logic                   s_axis_chan_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_chan_tdata,
    input  logic [CHAN_USER_W-1:0] s_axis_chan_tuser,
    input  logic                   s_axis_chan_tlast,

    // Received vectors
    input  logic                  s_axis_vec_tvalid,
    output logic                  s_axis_vec_tready,
    input  logic [ AXIS_IN_W-1:0] s_axis_vec_tdata,
    input  logic [VEC_USER_W-1:0] s_axis_vec_tuser,
    input  logic                  s_axis_vec_tlast,

    // LLRs
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [AXIS_OUT_W-1:0] m_axis_llr_tdata,
    output logic [LLR_USER_W-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    output logic irq
);

  localparam int unsigned JOB_W = 16;

  // Registers and control
  lsd_cfg_t        [   NUM_CFG-1:0]                         regs_cfg_table;
  logic                                                     regs_flush;
  lsd_bank_state_e [           1:0]                         bank_state;
  logic            [           1:0][             JOB_W-1:0] bank_job;
  logic                                                     flushed_q;

  // Channel path
  logic                                                     chan_bank_free;
  logic                                                     chan_bank;
  logic                                                     chan_busy;
  logic                                                     chan_job_start;
  lsd_cfg_t                                                 chan_job_cfg;
  logic                                                     chan_job_end;
  logic                                                     chan_job_done;
  logic                                                     chan_err_short;
  logic                                                     chan_err_index;
  logic                                                     qr_in_valid;
  logic                                                     qr_in_ready;
  lsd_qr_in_t                                               qr_in;
  logic                                                     qr_wr_valid;
  lsd_store_wr_t                                            qr_wr;
  logic                                                     qr_done_valid;
  logic                                                     qr_done_bank;
  logic            [           1:0]                         bank_clear;
  logic                                                     store_err_dup;

  // Vector path
  logic                                                     advance_lead;
  logic                                                     phase;
  logic                                                     vec_bank_ok;
  logic                                                     vec_bank;
  lsd_cfg_t                                                 vec_cfg;
  lsd_cfg_t                                                 vec_cfg_next;
  logic                                                     vec_accept;
  logic                                                     vec_first;
  logic                                                     vec_last;
  logic                                                     vec_bank_release;
  logic                                                     vec_release_bank;
  logic                                                     vec_err_unloaded;
  logic                                                     vec_busy;
  logic                                                     vec_job_done;
  logic                                                     beat_taken;
  logic                                                     store_rd_valid;
  logic                                                     store_rd_bank;
  logic            [     SUB_W-1:0]                         store_rd_subcarrier;
  lsd_chan_entry_t                                          store_entry;
  logic                                                     store_loaded;
  logic                                                     store_valid;
  logic                                                     rot_in_valid;
  logic            [    NUM_QH-1:0][   $bits(lsd_qh_t)-1:0] rot_in_qh;
  logic            [     NUM_R-1:0][               R_W-1:0] rot_in_r;
  lsd_iq_t         [    MAX_NR-1:0]                         rot_in_y;
  logic            [           2:0]                         rot_in_nt;
  logic            [           2:0]                         rot_in_nr;
  lsd_mod_e                                                 rot_in_modulation;
  logic            [           3:0]                         rot_in_k;
  logic                                                     rot_out_valid;
  lsd_ctx_t                                                 rot_out_ctx;
  logic            [ NUM_CORES-1:0]                         core_ctx_valid;
  logic                                                     core_ctx_slot;
  lsd_ctx_t                                                 core_ctx;
  lsd_cand_list_t  [ NUM_CORES-1:0][NUM_SLOTS_PER_CORE-1:0] cand_list;
  logic                                                     be_valid;
  lsd_cand_list_t                                           be_list;
  lsd_side_t                                                be_side;
  logic                                                     beat_valid;
  logic            [AXIS_OUT_W-1:0]                         beat_llr;
  logic            [LLR_USER_W-1:0]                         beat_user;
  logic                                                     beat_last;

  // Registers
  lsd_regs #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .cfg_table    (regs_cfg_table),
      .flush        (regs_flush),
      .bank_state   (bank_state),
      .bank_job     (bank_job),
      .busy         (chan_busy | vec_busy),
      .flushed      (flushed_q),
      .chan_job_done(chan_job_done),
      .vec_job_done (vec_job_done),
      .beat_taken   (beat_taken),
      .err_short    (chan_err_short),
      .err_index    (chan_err_index),
      .err_dup      (store_err_dup),
      .err_unloaded (vec_err_unloaded),
      .irq          (irq)
  );

  // Both paths are empty once the flush has cleared them and no beat waits on the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= regs_flush & ~chan_busy & ~vec_busy;
    end
  end

  // Advance tree leaves
  logic [NUM_CORES-1:0][CORE_LEAVES-1:0] core_advance;
  logic [DISPATCH_LEAVES-1:0] dispatch_advance;
  logic [STORE_LEAVES-1:0] store_advance;
  logic [ROTATE_LEAVES-1:0] rotate_advance;
  logic [BACKEND_LEAVES-1:0] backend_advance;
  logic [OUTBUF_LEAVES-1:0] outbuf_advance;

  // Channel path
  lsd_chan_if u_chan_if (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (regs_flush),
      .cfg_table         (regs_cfg_table),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(s_axis_chan_tready),
      .s_axis_chan_tdata (s_axis_chan_tdata),
      .s_axis_chan_tuser (s_axis_chan_tuser),
      .s_axis_chan_tlast (s_axis_chan_tlast),
      .chan_bank_free    (chan_bank_free),
      .chan_bank         (chan_bank),
      .chan_job_start    (chan_job_start),
      .chan_job_cfg      (chan_job_cfg),
      .chan_job_end      (chan_job_end),
      .qr_in_valid       (qr_in_valid),
      .qr_in_ready       (qr_in_ready),
      .qr_in             (qr_in),
      .err_short         (chan_err_short),
      .err_index         (chan_err_index)
  );

  lsd_bank_ctrl u_bank_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (regs_flush),
      .chan_job_start  (chan_job_start),
      .chan_job_cfg    (chan_job_cfg),
      .chan_job_end    (chan_job_end),
      .chan_bank_free  (chan_bank_free),
      .chan_bank       (chan_bank),
      .chan_busy       (chan_busy),
      .qr_done_valid   (qr_done_valid),
      .qr_done_bank    (qr_done_bank),
      .bank_clear      (bank_clear),
      .chan_job_done   (chan_job_done),
      .vec_accept      (vec_accept),
      .vec_first       (vec_first),
      .vec_last        (vec_last),
      .vec_bank_ok     (vec_bank_ok),
      .vec_bank        (vec_bank),
      .vec_cfg         (vec_cfg),
      .vec_cfg_next    (vec_cfg_next),
      .vec_bank_release(vec_bank_release),
      .vec_release_bank(vec_release_bank),
      .bank_state      (bank_state),
      .bank_job        (bank_job)
  );

  lsd_qr u_qr (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (regs_flush),
      .qr_in_valid  (qr_in_valid),
      .qr_in_ready  (qr_in_ready),
      .qr_in        (qr_in),
      .qr_wr_valid  (qr_wr_valid),
      .qr_wr        (qr_wr),
      .qr_done_valid(qr_done_valid),
      .qr_done_bank (qr_done_bank)
  );

  lsd_chan_store #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (store_advance),
      .flush              (regs_flush),
      .bank_clear         (bank_clear),
      .qr_wr_valid        (qr_wr_valid),
      .qr_wr              (qr_wr),
      .err_dup            (store_err_dup),
      .store_rd_valid     (store_rd_valid),
      .store_rd_bank      (store_rd_bank),
      .store_rd_subcarrier(store_rd_subcarrier),
      .store_valid        (store_valid),
      .store_entry        (store_entry),
      .store_loaded       (store_loaded)
  );

  // Vector path
  lsd_dispatch #(
      .NUM_CORES  (NUM_CORES),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (dispatch_advance),
      .flush              (regs_flush),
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
      .err_unloaded       (vec_err_unloaded),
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

  lsd_rotate u_rotate (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          (rotate_advance),
      .flush            (regs_flush),
      .rot_in_valid     (rot_in_valid),
      .rot_in_qh        (rot_in_qh),
      .rot_in_r         (rot_in_r),
      .rot_in_y         (rot_in_y),
      .rot_in_nt        (rot_in_nt),
      .rot_in_nr        (rot_in_nr),
      .rot_in_modulation(rot_in_modulation),
      .rot_in_k         (rot_in_k),
      .rot_out_valid    (rot_out_valid),
      .rot_out_ctx      (rot_out_ctx)
  );

  // Search cores
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    lsd_core u_core (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (core_advance[core]),
        .flush    (regs_flush),
        .phase    (phase),
        .ctx_valid(core_ctx_valid[core]),
        .ctx_slot (core_ctx_slot),
        .ctx      (core_ctx),
        .cand_list(cand_list[core])
    );
  end

  lsd_backend u_backend (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (backend_advance),
      .flush     (regs_flush),
      .be_valid  (be_valid),
      .be_list   (be_list),
      .be_side   (be_side),
      .beat_valid(beat_valid),
      .beat_llr  (beat_llr),
      .beat_user (beat_user),
      .beat_last (beat_last)
  );

  lsd_outbuf u_outbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (regs_flush),
      .beat_valid       (beat_valid),
      .beat_llr         (beat_llr),
      .beat_user        (beat_user),
      .beat_last        (beat_last),
      .advance_lead     (advance_lead),
      .advance          (outbuf_advance),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .vec_accept       (vec_accept),
      .beat_taken       (beat_taken),
      .vec_job_done     (vec_job_done),
      .vec_busy         (vec_busy)
  );

  // Advance distribution
  lsd_advance_tree #(
      .NUM_CORES(NUM_CORES)
  ) u_advance_tree (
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

endmodule

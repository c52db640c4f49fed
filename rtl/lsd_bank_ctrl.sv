// Bank states and job numbers of the channel store
//
// Each bank walks FREE, LOADING, READY, ACTIVE and back to FREE, and records the job that owns it
// and the configuration that job copied. Channel job n and vector job n both use bank n mod 2, so
// the two job counters pick the bank of each path. Flush returns both banks to FREE and both job
// numbers to zero.
module lsd_bank_ctrl
  import lsd_pkg::*;
#(
    localparam int unsigned JOB_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Channel path
    input  logic     chan_job_start,
    input  lsd_cfg_t chan_job_cfg,
    input  logic     chan_job_end,
    output logic     chan_bank_free,
    output logic     chan_bank,
    output logic     chan_busy,

    // QR unit and channel store
    input  logic       qr_done_valid,
    input  logic       qr_done_bank,
    output logic [1:0] bank_clear,
    output logic       chan_job_done,

    // Vector path
    input  logic     vec_accept,
    input  logic     vec_first,
    input  logic     vec_last,
    output logic     vec_bank_ok,
    output logic     vec_bank,
    output lsd_cfg_t vec_cfg,
    output lsd_cfg_t vec_cfg_next,
    input  logic     vec_bank_release,
    input  logic     vec_release_bank,

    // Status
    output lsd_bank_state_e [1:0]            bank_state,
    output logic            [1:0][JOB_W-1:0] bank_job
);

  logic [JOB_W-1:0] chan_job_q;
  logic [JOB_W-1:0] vec_job_q;
  lsd_bank_state_e [1:0] state_q;
  logic [1:0][JOB_W-1:0] owner_q;
  lsd_cfg_t [1:0] cfg_q;
  lsd_cfg_t [1:0] cfg_d;
  logic [1:0] bank_clear_q;
  logic chan_job_done_q;

  // Job numbers
  logic chan_job_enable;
  logic [JOB_W-1:0] chan_job_d;
  logic vec_job_enable;
  logic [JOB_W-1:0] vec_job_d;

  assign chan_job_enable = flush || chan_job_end;
  assign chan_job_d = flush ? '0 : chan_job_q + 1'b1;
  assign vec_job_enable = flush || (vec_accept && vec_last);
  assign vec_job_d = flush ? '0 : vec_job_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_job_q <= '0;
    end else if (chan_job_enable) begin
      chan_job_q <= chan_job_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_job_q <= '0;
    end else if (vec_job_enable) begin
      vec_job_q <= vec_job_d;
    end
  end

  // Bank states
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic BANK = bank;
    logic start;
    logic loaded;
    logic activate;
    logic release_bank;
    lsd_bank_state_e state_d;
    logic start_enable;

    assign start = chan_job_start && (chan_job_q[0] == BANK);
    assign loaded = qr_done_valid && (qr_done_bank == BANK);
    assign activate = vec_accept && vec_first && (vec_job_q[0] == BANK);
    assign release_bank = vec_bank_release && (vec_release_bank == BANK);

    always_comb begin
      state_d = state_q[bank];
      unique case (state_q[bank])
        BANK_FREE: begin
          if (start) begin
            state_d = BANK_LOADING;
          end
        end
        BANK_LOADING: begin
          if (loaded) begin
            state_d = BANK_READY;
          end
        end
        BANK_READY: begin
          if (activate) begin
            state_d = BANK_ACTIVE;
          end
        end
        BANK_ACTIVE: begin
          if (release_bank) begin
            state_d = BANK_FREE;
          end
        end
      endcase
      if (flush) begin
        state_d = BANK_FREE;
      end
    end

    assign start_enable = !flush && start && (state_q[bank] == BANK_FREE);
    assign cfg_d[bank]  = start_enable ? chan_job_cfg : cfg_q[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[bank] <= BANK_FREE;
      end else begin
        state_q[bank] <= state_d;
      end
    end

    // Owner and configuration
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_q[bank] <= '0;
      end else if (flush || start_enable) begin
        owner_q[bank] <= flush ? '0 : chan_job_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[bank] <= CFG_RESET;
      end else if (start_enable) begin
        cfg_q[bank] <= chan_job_cfg;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_clear_q[bank] <= 1'b0;
      end else begin
        bank_clear_q[bank] <= start_enable;
      end
    end
  end

  // Ready pulse for the job counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_job_done_q <= 1'b0;
    end else begin
      chan_job_done_q <= !flush && qr_done_valid && (state_q[qr_done_bank] == BANK_LOADING);
    end
  end

  // Outputs
  assign chan_bank = chan_job_q[0];
  assign chan_bank_free = state_q[chan_bank] == BANK_FREE;
  assign chan_busy = (state_q[0] == BANK_LOADING) || (state_q[1] == BANK_LOADING);

  assign vec_bank = vec_job_q[0];
  assign vec_bank_ok = ((state_q[vec_bank] == BANK_READY) || (state_q[vec_bank] == BANK_ACTIVE)) &&
      (owner_q[vec_bank] == vec_job_q);
  assign vec_cfg = cfg_q[vec_bank];

  // Configuration of the next cycle, for the dispatcher's schedule lookup
  logic vec_bank_next;

  assign vec_bank_next = vec_job_enable ? vec_job_d[0] : vec_job_q[0];
  assign vec_cfg_next = cfg_d[vec_bank_next];

  assign bank_clear = bank_clear_q;
  assign chan_job_done = chan_job_done_q;
  assign bank_state = state_q;
  assign bank_job = owner_q;

endmodule

// Register file and APB4 slave of the detector
//
// Every access is decoded in its setup phase into a request register, so the access phase drives
// prdata and pslverr from flops and applies a write at its end. The configuration table, CTRL,
// IRQ state and the counters live here, and the P, II and L figures are read from a constant
// table that is built at elaboration for every legal (Nt, modulation, K).
module lsd_regs
  import lsd_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned STORE_DEPTH = 1024,
    localparam int unsigned JOB_W = 16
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

    // Configuration and control
    output lsd_cfg_t [NUM_CFG-1:0] cfg_table,
    output logic                   flush,

    // Status inputs
    input lsd_bank_state_e [1:0]            bank_state,
    input logic            [1:0][JOB_W-1:0] bank_job,
    input logic                             busy,
    input logic                             flushed,

    // Event pulses
    input logic chan_job_done,
    input logic vec_job_done,
    input logic beat_taken,
    input logic err_short,
    input logic err_index,
    input logic err_dup,
    input logic err_unloaded,

    output logic irq
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned WIDE_COUNT_W = 32;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_ERR = 5;
  localparam int unsigned NUM_NT = MAX_NT;
  localparam int unsigned NUM_MOD = 4;
  localparam int unsigned K_W = 4;
  localparam int unsigned NUM_K = 2 ** K_W;
  localparam int unsigned ERR_INDEX_W = $clog2(NUM_ERR);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4C53_4431;
  localparam logic [APB_DATA_W-1:0] PARAMS_VALUE = {
    8'd0, 8'(NUM_CFG), 8'($clog2(STORE_DEPTH)), 8'(NUM_CORES)
  };

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_PARAMS = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_BANK0_JOB = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_BANK1_JOB = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_CHAN_JOBS = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] WORD_VEC_JOBS = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] WORD_VEC_COUNT = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_FIRST = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_LAST = WORD_W'(12'h040 >> 2);
  localparam logic [3:0] CFG_PAGE = 4'h1;

  // Error counter order, from ERR_SHORT upward
  localparam int unsigned ERR_SHORT = 0;
  localparam int unsigned ERR_INDEX = 1;
  localparam int unsigned ERR_DUP = 2;
  localparam int unsigned ERR_UNLOADED = 3;
  localparam int unsigned ERR_APB = 4;

  // Word inside a configuration entry
  typedef enum logic [1:0] {
    ENTRY_CFG = 2'd0,
    ENTRY_P   = 2'd1,
    ENTRY_II  = 2'd2,
    ENTRY_L   = 2'd3
  } entry_word_e;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CTRL,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_ERR,
    TARGET_CFG
  } target_e;

  typedef struct packed {
    logic                  write;
    logic                  refuse;
    target_e               target;
    logic [3:0]            index;
    logic [APB_DATA_W-1:0] rdata;
    lsd_cfg_t              cfg;
    logic                  low_strobe;
    logic [1:0]            low_bits;
  } request_t;

  typedef struct packed {
    logic error;
    logic job_done;
  } irq_bits_t;

  // Entry image as seen on the bus
  function automatic logic [APB_DATA_W-1:0] cfg_image(input lsd_cfg_t cfg);
    return {
      1'b0,
      cfg.llr_clip,
      4'b0,
      cfg.llr_shift,
      cfg.k,
      2'b0,
      cfg.modulation,
      1'b0,
      cfg.nr,
      1'b0,
      cfg.nt
    };
  endfunction

  // Timing figures of every configuration
  // The table has a row for every value of the K field, so the read cannot pass its end. Rows
  // outside the legal range repeat the nearest legal K.
  lsd_timing_t [NUM_NT-1:0][NUM_MOD-1:0][NUM_K-1:0] timing_table;

  for (genvar nt = 1; nt <= NUM_NT; nt++) begin : g_timing_nt
    for (genvar modulation = 0; modulation < NUM_MOD; modulation++) begin : g_timing_mod
      for (genvar k = 0; k < NUM_K; k++) begin : g_timing_k
        localparam int unsigned LEGAL_K = (k < MIN_K) ? MIN_K : ((k > MAX_K) ? MAX_K : k);
        localparam lsd_timing_t TIMING = timing_of(nt, lsd_mod_e'(modulation), LEGAL_K, NUM_CORES);
        assign timing_table[nt-1][modulation][k] = TIMING;
      end
    end
  end

  // State
  lsd_cfg_t [NUM_CFG-1:0] cfg_q;
  logic flush_q;
  irq_bits_t irq_status_q;
  irq_bits_t irq_enable_q;
  logic irq_q;
  logic [NUM_ERR-1:0][COUNT_W-1:0] err_count_q;
  logic [WIDE_COUNT_W-1:0] chan_jobs_q;
  logic [WIDE_COUNT_W-1:0] vec_jobs_q;
  logic [WIDE_COUNT_W-1:0] vec_count_q;
  request_t request_q;

  // Setup phase decode
  logic [WORD_W-1:0] setup_word;
  logic [3:0] setup_entry;
  entry_word_e setup_entry_word;
  logic setup_cfg_page;
  logic setup_err_word;
  logic [ERR_INDEX_W-1:0] setup_err_index;
  logic [COUNT_W-1:0] setup_err_count;
  lsd_cfg_t setup_cfg;
  lsd_cfg_t setup_merged_cfg;
  lsd_timing_t setup_timing;
  request_t setup_request;
  logic setup_load;

  assign setup_word = paddr[APB_ADDR_W-1:2];
  assign setup_cfg_page = paddr[APB_ADDR_W-1:8] == CFG_PAGE;
  assign setup_entry = paddr[7:4];
  assign setup_entry_word = entry_word_e'(paddr[3:2]);
  assign setup_err_word = (setup_word >= WORD_ERR_FIRST) && (setup_word <= WORD_ERR_LAST);
  assign setup_err_index = ERR_INDEX_W'(setup_word - WORD_ERR_FIRST);

  // Error counter read, one compare per counter so the index never passes the array
  always_comb begin
    setup_err_count = '0;
    for (int unsigned counter = 0; counter < NUM_ERR; counter++) begin
      if (setup_err_index == ERR_INDEX_W'(counter)) begin
        setup_err_count = err_count_q[counter];
      end
    end
  end

  assign setup_cfg = cfg_q[setup_entry];
  assign setup_timing = timing_table[2'(setup_cfg.nt-3'd1)][setup_cfg.modulation][setup_cfg.k];

  // Entry after the write, byte strobes applied
  always_comb begin
    setup_merged_cfg = setup_cfg;
    if (pstrb[0]) begin
      setup_merged_cfg.nt = pwdata[2:0];
      setup_merged_cfg.nr = pwdata[6:4];
    end
    if (pstrb[1]) begin
      setup_merged_cfg.modulation = lsd_mod_e'(pwdata[9:8]);
      setup_merged_cfg.k = pwdata[15:12];
    end
    if (pstrb[2]) begin
      setup_merged_cfg.llr_shift = pwdata[19:16];
    end
    if (pstrb[3]) begin
      setup_merged_cfg.llr_clip = pwdata[30:24];
    end
  end

  always_comb begin
    setup_request            = '0;
    setup_request.write      = pwrite;
    setup_request.index      = setup_cfg_page ? setup_entry : 4'(setup_word - WORD_ERR_FIRST);
    setup_request.low_strobe = pstrb[0];
    setup_request.low_bits   = pstrb[0] ? pwdata[1:0] : 2'b00;
    setup_request.cfg        = setup_merged_cfg;

    if (setup_cfg_page) begin
      unique case (setup_entry_word)
        ENTRY_CFG: begin
          setup_request.target = TARGET_CFG;
          setup_request.rdata  = cfg_image(setup_cfg);
          setup_request.refuse = pwrite && !cfg_legal(setup_request.cfg);
        end
        ENTRY_P: begin
          setup_request.rdata  = APB_DATA_W'(setup_timing.p);
          setup_request.refuse = pwrite;
        end
        ENTRY_II: begin
          setup_request.rdata  = APB_DATA_W'(setup_timing.ii);
          setup_request.refuse = pwrite;
        end
        ENTRY_L: begin
          setup_request.rdata  = APB_DATA_W'(setup_timing.l);
          setup_request.refuse = pwrite;
        end
      endcase
    end else if (setup_err_word) begin
      setup_request.target = TARGET_ERR;
      setup_request.rdata  = APB_DATA_W'(setup_err_count);
    end else begin
      case (setup_word)
        WORD_ID: begin
          setup_request.rdata  = ID_VALUE;
          setup_request.refuse = pwrite;
        end
        WORD_PARAMS: begin
          setup_request.rdata  = PARAMS_VALUE;
          setup_request.refuse = pwrite;
        end
        WORD_CTRL: begin
          setup_request.target = TARGET_CTRL;
          setup_request.rdata  = APB_DATA_W'(flush_q);
        end
        WORD_STATUS: begin
          setup_request.rdata = APB_DATA_W'({
            flushed && flush_q, busy, bank_state[1], bank_state[0]
          });
          setup_request.refuse = pwrite;
        end
        WORD_BANK0_JOB: begin
          setup_request.rdata  = APB_DATA_W'(bank_job[0]);
          setup_request.refuse = pwrite;
        end
        WORD_BANK1_JOB: begin
          setup_request.rdata  = APB_DATA_W'(bank_job[1]);
          setup_request.refuse = pwrite;
        end
        WORD_CHAN_JOBS: begin
          setup_request.rdata  = chan_jobs_q;
          setup_request.refuse = pwrite;
        end
        WORD_VEC_JOBS: begin
          setup_request.rdata  = vec_jobs_q;
          setup_request.refuse = pwrite;
        end
        WORD_VEC_COUNT: begin
          setup_request.rdata  = vec_count_q;
          setup_request.refuse = pwrite;
        end
        WORD_IRQ_STATUS: begin
          setup_request.target = TARGET_IRQ_STATUS;
          setup_request.rdata  = APB_DATA_W'(irq_status_q);
        end
        WORD_IRQ_ENABLE: begin
          setup_request.target = TARGET_IRQ_ENABLE;
          setup_request.rdata  = APB_DATA_W'(irq_enable_q);
        end
        default: begin
          setup_request.refuse = 1'b1;
        end
      endcase
    end

    if (setup_request.refuse) begin
      setup_request.target = TARGET_NONE;
    end
  end

  // Request register
  //
  // We leave this register without reset. APB puts a setup phase before every access phase, and
  // loading it in reset as well lets an access that was started in reset finish with the reset
  // state.
  assign setup_load = psel && !penable;

  always_ff @(posedge clk) begin
    if (setup_load) begin
      request_q <= setup_request;
    end
  end

  // Access phase
  logic out_of_reset_q;
  logic access_done;
  logic access_refused;
  logic write_done;

  // An access phase in the first cycle after the release waits one cycle, because pready takes
  // the reset from this register and not from rst_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign pready = out_of_reset_q && psel && penable;
  assign pslverr = pready && request_q.refuse;
  assign prdata = request_q.rdata;

  assign access_done = pready;
  assign access_refused = access_done && request_q.refuse;
  assign write_done = access_done && request_q.write && !request_q.refuse;

  // Configuration table
  for (genvar entry = 0; entry < NUM_CFG; entry++) begin : g_cfg
    localparam logic [3:0] INDEX = entry;
    logic cfg_enable;

    assign cfg_enable = write_done && (request_q.target == TARGET_CFG) &&
        (request_q.index == INDEX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[entry] <= CFG_RESET;
      end else if (cfg_enable) begin
        cfg_q[entry] <= request_q.cfg;
      end
    end
  end

  assign cfg_table = cfg_q;

  // CTRL and IRQ_ENABLE
  logic ctrl_enable;
  logic irq_enable_enable;

  assign ctrl_enable = write_done && request_q.low_strobe && (request_q.target == TARGET_CTRL);
  assign irq_enable_enable = write_done && request_q.low_strobe &&
      (request_q.target == TARGET_IRQ_ENABLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if (ctrl_enable) begin
      flush_q <= request_q.low_bits[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_enable) begin
      irq_enable_q <= request_q.low_bits;
    end
  end

  assign flush = flush_q;

  // Error counters
  logic [NUM_ERR-1:0] err_event;
  logic [NUM_ERR-1:0] err_clear;

  assign err_event[ERR_SHORT] = err_short;
  assign err_event[ERR_INDEX] = err_index;
  assign err_event[ERR_DUP] = err_dup;
  assign err_event[ERR_UNLOADED] = err_unloaded;
  assign err_event[ERR_APB] = access_refused;

  for (genvar counter = 0; counter < NUM_ERR; counter++) begin : g_err
    localparam logic [3:0] INDEX = counter;
    logic count_enable;
    logic [COUNT_W-1:0] count_d;

    // A clearing write in the same cycle as an event wins
    assign err_clear[counter] = write_done && (request_q.target == TARGET_ERR) &&
        (request_q.index == INDEX);
    assign count_enable = err_clear[counter] ||
        (err_event[counter] && (err_count_q[counter] != '1));
    assign count_d = err_clear[counter] ? '0 : err_count_q[counter] + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_count_q[counter] <= '0;
      end else if (count_enable) begin
        err_count_q[counter] <= count_d;
      end
    end
  end

  // Job and beat counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_jobs_q <= '0;
    end else if (chan_job_done) begin
      chan_jobs_q <= chan_jobs_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_jobs_q <= '0;
    end else if (vec_job_done) begin
      vec_jobs_q <= vec_jobs_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_count_q <= '0;
    end else if (beat_taken) begin
      vec_count_q <= vec_count_q + 1'b1;
    end
  end

  // IRQ_STATUS, an event beats a write-one-to-clear
  irq_bits_t irq_set;
  irq_bits_t irq_clear;
  irq_bits_t irq_status_d;

  assign irq_set.job_done = vec_job_done;
  assign irq_set.error = |err_event;
  assign irq_clear = (write_done && (request_q.target == TARGET_IRQ_STATUS)) ?
      irq_bits_t'(request_q.low_bits) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Ignored inputs, reserved bits and the S1 figure
  logic unused_bits;
  assign unused_bits = ^{
    pprot, paddr[1:0], pwdata[31], pwdata[23:20], pwdata[11:10], pwdata[7], pwdata[3], setup_timing.s1
  };

endmodule

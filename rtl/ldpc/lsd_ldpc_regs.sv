// Register file and APB4 slave of the LDPC decoder
//
// The address is decoded in the setup phase into a request register, and the access phase reads
// the live register values through it and applies a write at its end, so every access takes the
// two APB cycles and no more, except one whose access phase falls in the first cycle after reset.
// The job table, IRQ state and counters live here, and the input unit reads a job table entry
// combinationally on the first beat of a job.
module lsd_ldpc_regs
  import lsd_ldpc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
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

    // Job table read port
    input  logic       [JOB_W-1:0] input_regs_job,
    output job_entry_t             regs_input_entry,

    // Input unit
    input logic input_regs_framing_error,
    input logic input_regs_config_error,
    input logic input_regs_open,
    input logic input_regs_holding,

    // Dispatch and output units
    input logic dispatch_regs_busy,
    input logic output_regs_codeword,
    input logic output_regs_criterion_fail,
    input logic output_regs_job_end,
    input logic output_regs_sending,

    output logic regs_flush,
    output logic irq
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_COUNTERS = 4;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned NUM_IRQ = 4;
  localparam int unsigned FIELD_W = 3;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4C44_5043;
  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = APB_DATA_W'(NUM_CORES);

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_CONFIG = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNT_CODEWORDS = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNT_CRITERION_FAIL = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNT_FRAMING = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNT_CONFIG = WORD_W'(12'h02C >> 2);
  localparam logic [APB_ADDR_W-1:0] JOB_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] JOB_STRIDE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] JOB_SPAN = APB_ADDR_W'(NUM_JOBS) * JOB_STRIDE;

  // Counter order
  localparam int unsigned COUNT_CODEWORDS = 0;
  localparam int unsigned COUNT_CRITERION_FAIL = 1;
  localparam int unsigned COUNT_FRAMING = 2;
  localparam int unsigned COUNT_CONFIG = 3;

  // Word inside a job table entry
  typedef enum logic [FIELD_W-1:0] {
    FIELD_CFG       = 3'd0,
    FIELD_CODEWORDS = 3'd1,
    FIELD_SHORTEN   = 3'd2,
    FIELD_PUNCTURE  = 3'd3,
    FIELD_REPEAT    = 3'd4
  } job_field_e;

  typedef enum logic [3:0] {
    TARGET_RESERVED,
    TARGET_ID,
    TARGET_CTRL,
    TARGET_STATUS,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_CONFIG,
    TARGET_COUNT,
    TARGET_JOB
  } target_e;

  typedef struct packed {
    logic               write;
    logic               refuse;
    target_e            target;
    logic [1:0]         counter;
    logic [JOB_W-1:0]   entry;
    logic [FIELD_W-1:0] field;
  } request_t;

  typedef struct packed {
    logic config_error;
    logic framing_error;
    logic criterion_fail;
    logic job_end;
  } irq_bits_t;

  localparam job_entry_t JOB_RESET = '{
      length: LENGTH_648,
      rate: RATE_1_2,
      limit: ITER_W'(ITER_LIMIT_RESET),
      early_stop: 1'b0,
      default: '0
  };

  localparam request_t REQUEST_RESET = '{
      write: 1'b0,
      refuse: 1'b1,
      target: TARGET_RESERVED,
      default: '0
  };

  // State
  job_entry_t [NUM_JOBS-1:0] job_q;
  irq_bits_t irq_status_q;
  irq_bits_t irq_enable_q;
  logic irq_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_q;
  logic flush_q;
  request_t request_q;

  // Setup phase decode
  logic [WORD_W-1:0] setup_word;
  logic [APB_ADDR_W-1:0] setup_job_offset;
  logic setup_job_page;
  logic setup_aligned;
  request_t setup_request;
  logic setup_load;

  assign setup_word = paddr[APB_ADDR_W-1:2];
  assign setup_aligned = paddr[1:0] == 2'b00;
  assign setup_job_offset = paddr - JOB_BASE;
  assign setup_job_page = (paddr >= JOB_BASE) && (setup_job_offset < JOB_SPAN);

  always_comb begin
    setup_request = '0;
    setup_request.write = pwrite;
    setup_request.entry = setup_job_offset[8:5];
    setup_request.field = setup_job_offset[4:2];

    if (setup_job_page) begin
      setup_request.target = TARGET_JOB;
    end else begin
      unique case (setup_word)
        WORD_ID: setup_request.target = TARGET_ID;
        WORD_CTRL: setup_request.target = TARGET_CTRL;
        WORD_STATUS: setup_request.target = TARGET_STATUS;
        WORD_IRQ_STATUS: setup_request.target = TARGET_IRQ_STATUS;
        WORD_IRQ_ENABLE: setup_request.target = TARGET_IRQ_ENABLE;
        WORD_CONFIG: setup_request.target = TARGET_CONFIG;
        WORD_COUNT_CODEWORDS: begin
          setup_request.target  = TARGET_COUNT;
          setup_request.counter = 2'(COUNT_CODEWORDS);
        end
        WORD_COUNT_CRITERION_FAIL: begin
          setup_request.target  = TARGET_COUNT;
          setup_request.counter = 2'(COUNT_CRITERION_FAIL);
        end
        WORD_COUNT_FRAMING: begin
          setup_request.target  = TARGET_COUNT;
          setup_request.counter = 2'(COUNT_FRAMING);
        end
        WORD_COUNT_CONFIG: begin
          setup_request.target  = TARGET_COUNT;
          setup_request.counter = 2'(COUNT_CONFIG);
        end
        default: setup_request.refuse = 1'b1;
      endcase
    end

    if (!setup_aligned || (pwrite && (pstrb != 4'b1111))) begin
      setup_request.refuse = 1'b1;
    end
  end

  // Request register
  //
  // An access whose setup phase falls in reset keeps the reset request, which is refused, so it
  // ends with pslverr once pready rises instead of acting on a stale decode.
  assign setup_load = psel && !penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= REQUEST_RESET;
    end else if (setup_load) begin
      request_q <= setup_request;
    end
  end

  // Out of reset. pready takes this register instead of rst_n, so that the reset input reaches no
  // output port through logic. An access phase in the first cycle after reset waits one cycle.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Access phase
  logic access;
  logic write_done;
  logic read_done;

  assign access = psel && penable && out_of_reset_q;
  assign write_done = access && request_q.write && !request_q.refuse;
  assign read_done = access && !request_q.write && !request_q.refuse;

  assign pready = out_of_reset_q;
  assign pslverr = access && request_q.refuse;

  // Read data
  job_entry_t read_entry;
  logic [APB_DATA_W-1:0] read_value;

  assign read_entry = job_q[request_q.entry];

  always_comb begin
    read_value = '0;
    unique case (request_q.target)
      TARGET_ID: read_value = ID_VALUE;
      TARGET_STATUS: begin
        read_value[0] = input_regs_open;
        read_value[1] = input_regs_holding || dispatch_regs_busy;
        read_value[2] = output_regs_sending;
      end
      TARGET_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_q);
      TARGET_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_q);
      TARGET_CONFIG: read_value = CONFIG_VALUE;
      TARGET_COUNT: read_value = count_q[request_q.counter];
      TARGET_JOB: begin
        case (request_q.field)
          FIELD_CFG: begin
            read_value[1:0] = read_entry.length;
            read_value[3:2] = read_entry.rate;
            read_value[7:4] = read_entry.limit;
            read_value[8]   = read_entry.early_stop;
          end
          FIELD_CODEWORDS: read_value[15:0] = read_entry.codewords;
          FIELD_SHORTEN: read_value = {read_entry.shorten_extra, read_entry.shorten_base};
          FIELD_PUNCTURE: read_value = {read_entry.puncture_extra, read_entry.puncture_base};
          FIELD_REPEAT: read_value = {read_entry.repeat_extra, read_entry.repeat_base};
          default: read_value = '0;
        endcase
      end
      default: read_value = '0;
    endcase
  end

  assign prdata = read_done ? read_value : '0;

  // Job table
  for (genvar entry = 0; entry < NUM_JOBS; entry++) begin : g_job
    logic entry_write;
    logic cfg_enable;
    logic codewords_enable;
    logic shorten_enable;
    logic puncture_enable;
    logic repeat_enable;

    assign entry_write = write_done && (request_q.target == TARGET_JOB) &&
        (request_q.entry == JOB_W'(entry));
    assign cfg_enable = entry_write && (request_q.field == FIELD_CFG);
    assign codewords_enable = entry_write && (request_q.field == FIELD_CODEWORDS);
    assign shorten_enable = entry_write && (request_q.field == FIELD_SHORTEN);
    assign puncture_enable = entry_write && (request_q.field == FIELD_PUNCTURE);
    assign repeat_enable = entry_write && (request_q.field == FIELD_REPEAT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[entry].length <= JOB_RESET.length;
        job_q[entry].rate <= JOB_RESET.rate;
        job_q[entry].limit <= JOB_RESET.limit;
        job_q[entry].early_stop <= JOB_RESET.early_stop;
      end else if (cfg_enable) begin
        job_q[entry].length <= length_e'(pwdata[1:0]);
        job_q[entry].rate <= rate_e'(pwdata[3:2]);
        job_q[entry].limit <= pwdata[7:4];
        job_q[entry].early_stop <= pwdata[8];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[entry].codewords <= '0;
      end else if (codewords_enable) begin
        job_q[entry].codewords <= pwdata[15:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[entry].shorten_base  <= '0;
        job_q[entry].shorten_extra <= '0;
      end else if (shorten_enable) begin
        job_q[entry].shorten_base  <= pwdata[15:0];
        job_q[entry].shorten_extra <= pwdata[31:16];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[entry].puncture_base  <= '0;
        job_q[entry].puncture_extra <= '0;
      end else if (puncture_enable) begin
        job_q[entry].puncture_base  <= pwdata[15:0];
        job_q[entry].puncture_extra <= pwdata[31:16];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[entry].repeat_base  <= '0;
        job_q[entry].repeat_extra <= '0;
      end else if (repeat_enable) begin
        job_q[entry].repeat_base  <= pwdata[15:0];
        job_q[entry].repeat_extra <= pwdata[31:16];
      end
    end
  end

  assign regs_input_entry = job_q[input_regs_job];

  // FLUSH pulse, the cycle after the access phase
  logic flush_request;

  assign flush_request = write_done && (request_q.target == TARGET_CTRL) && pwdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_request;
    end
  end

  assign regs_flush = flush_q;

  // Counters, a clearing write and an event in one cycle leave 1
  logic [NUM_COUNTERS-1:0] count_event;

  assign count_event[COUNT_CODEWORDS] = output_regs_codeword;
  assign count_event[COUNT_CRITERION_FAIL] = output_regs_codeword && output_regs_criterion_fail;
  assign count_event[COUNT_FRAMING] = input_regs_framing_error;
  assign count_event[COUNT_CONFIG] = input_regs_config_error;

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_count
    logic count_clear;
    logic count_enable;
    logic [COUNTER_W-1:0] count_d;

    assign count_clear = write_done && (request_q.target == TARGET_COUNT) &&
        (request_q.counter == 2'(counter));
    assign count_enable = count_clear || count_event[counter];
    assign count_d = count_clear ? COUNTER_W'(count_event[counter]) : count_q[counter] + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[counter] <= '0;
      end else if (count_enable) begin
        count_q[counter] <= count_d;
      end
    end
  end

  // IRQ_ENABLE
  logic irq_enable_write;
  irq_bits_t irq_enable_d;

  assign irq_enable_write = write_done && (request_q.target == TARGET_IRQ_ENABLE);
  assign irq_enable_d = irq_enable_write ? irq_bits_t'(pwdata[NUM_IRQ-1:0]) : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // IRQ_STATUS, an event beats a write-one-to-clear
  irq_bits_t irq_set;
  irq_bits_t irq_clear;
  irq_bits_t irq_status_d;
  logic irq_status_enable;

  assign irq_set.job_end = output_regs_job_end;
  assign irq_set.criterion_fail = output_regs_codeword && output_regs_criterion_fail;
  assign irq_set.framing_error = input_regs_framing_error;
  assign irq_set.config_error = input_regs_config_error;
  assign irq_clear = (write_done && (request_q.target == TARGET_IRQ_STATUS)) ?
      irq_bits_t'(pwdata[NUM_IRQ-1:0]) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_status_enable = (irq_set != '0) || (irq_clear != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_status_enable) begin
      irq_status_q <= irq_status_d;
    end
  end

  // The line is registered from the next-state values, so it follows IRQ_STATUS and IRQ_ENABLE
  // in the same cycle without a glitch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // Ignored inputs and reserved bits
  logic unused_bits;
  assign unused_bits = ^pprot;

endmodule

// Assertions for the APB slave and register file of the LDPC decoder, bound beside it
module lsd_ldpc_regs_checker
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned NUM_COUNTERS = 4,
    localparam int unsigned COUNTER_W = 32,
    localparam int unsigned NUM_IRQ = 4
) (
    input logic clk,
    // The reset checks sample rst_n on the clock on purpose
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Events
    input logic input_regs_framing_error,
    input logic input_regs_config_error,
    input logic output_regs_codeword,
    input logic output_regs_criterion_fail,
    input logic output_regs_job_end,

    // Register state
    input job_entry_t [    NUM_JOBS-1:0]                job_table,
    input logic       [     NUM_IRQ-1:0]                irq_status,
    input logic       [     NUM_IRQ-1:0]                irq_enable,
    input logic       [NUM_COUNTERS-1:0][COUNTER_W-1:0] count,
    input logic                                         regs_flush,
    input logic                                         irq
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_FIRST = 12'h020;
  localparam logic [APB_ADDR_W-1:0] JOB_BASE = 12'h100;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Our own count of the cycles after reset, kept apart from the unit's register
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // Completed accesses
  logic access;
  logic write_done;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_COUNTERS-1:0] count_event;

  assign access = psel && penable && pready;
  assign write_done = access && pwrite && !pslverr;

  assign irq_event = {
    input_regs_config_error,
    input_regs_framing_error,
    output_regs_codeword && output_regs_criterion_fail,
    output_regs_job_end
  };
  assign count_event = {
    input_regs_config_error,
    input_regs_framing_error,
    output_regs_codeword && output_regs_criterion_fail,
    output_regs_codeword
  };

  // Previous cycle, kept in registers because the simulator mixes up the antecedents of |=>
  // properties across generate blocks
  logic setup_past_q;
  logic write_done_past_q;
  logic refused_write_past_q;
  logic flush_write_past_q;
  logic flush_past_q;
  logic [APB_ADDR_W-1:0] paddr_past_q;
  logic [NUM_IRQ-1:0] pwdata_past_q;
  logic [APB_ADDR_W+APB_DATA_W+5:0] request_past_q;
  job_entry_t [NUM_JOBS-1:0] job_table_past_q;
  logic [NUM_IRQ-1:0] irq_status_past_q;
  logic [NUM_IRQ-1:0] irq_enable_past_q;
  logic [NUM_IRQ-1:0] irq_event_past_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_past_q;
  logic [NUM_COUNTERS-1:0] count_event_past_q;

  always_ff @(posedge clk) begin
    setup_past_q <= psel && !penable;
    write_done_past_q <= write_done;
    refused_write_past_q <= access && pwrite && pslverr;
    flush_write_past_q <= write_done && (paddr == ADDR_CTRL) && pwdata[0];
    flush_past_q <= regs_flush;
    paddr_past_q <= paddr;
    pwdata_past_q <= pwdata[NUM_IRQ-1:0];
    request_past_q <= {paddr, pwrite, pwdata, pstrb, psel};
    job_table_past_q <= job_table;
    irq_status_past_q <= irq_status;
    irq_enable_past_q <= irq_enable;
    irq_event_past_q <= irq_event;
    count_past_q <= count;
    count_event_past_q <= count_event;
  end

  // Bus
  a_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  a_ready_in_first_cycle :
  assert property (disable iff (1'b0) !out_of_reset_q |-> !pready && !pslverr);

  a_no_wait_state :
  assert property (out_of_reset_q |-> pready);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_error_in_access :
  assert property (pslverr |-> psel && penable);

  a_read_data_idle :
  assert property (!(psel && penable && !pwrite) |-> prdata == '0);

  a_partial_write_refused :
  assert property (psel && penable && pwrite && (pstrb != 4'b1111) |-> pslverr);

  a_unaligned_refused :
  assert property (psel && penable && (paddr[1:0] != 2'b00) |-> pslverr);

  // Master side, so a broken bus model shows up here
  a_access_after_setup :
  assert property (setup_past_q |-> psel && penable);

  a_enable_with_select :
  assert property (penable |-> psel);

  // Case equality, because pwdata of a read may be X and then stays X
  a_stable_in_access :
  assert property (setup_past_q |-> {paddr, pwrite, pwdata, pstrb, psel} === request_past_q);

  // FLUSH is a pulse that follows a write of 1 to CTRL
  a_flush_after_write :
  assert property (regs_flush == flush_write_past_q);

  a_flush_pulse :
  assert property (flush_past_q |-> !regs_flush);

  // Interrupt line
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));

  a_irq_enable_by_write :
  assert property (irq_enable != irq_enable_past_q |->
                   write_done_past_q && (paddr_past_q == ADDR_IRQ_ENABLE));

  for (genvar bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin : g_irq
    a_irq_event_sets :
    assert property (irq_event_past_q[bit_index] |-> irq_status[bit_index]);

    a_irq_rise_by_event :
    assert property (irq_status[bit_index] && !irq_status_past_q[bit_index] |->
                     irq_event_past_q[bit_index]);

    a_irq_fall_by_write :
    assert property (!irq_status[bit_index] && irq_status_past_q[bit_index] |->
                     write_done_past_q && (paddr_past_q == ADDR_IRQ_STATUS) &&
                     pwdata_past_q[bit_index]);
  end

  // Counters step by one on an event and drop only on a write, to 1 with an event
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_count
    localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_COUNT_FIRST + APB_ADDR_W'(4 * counter);
    logic clear_past;

    assign clear_past = write_done_past_q && (paddr_past_q == ADDR);

    a_count_clear :
    assert property (clear_past |-> count[counter] == COUNTER_W'(count_event_past_q[counter]));

    a_count_step :
    assert property (!clear_past |->
                     count[counter] == count_past_q[counter] +
                     COUNTER_W'(count_event_past_q[counter]));
  end

  // Job table entries change only by a write to them
  for (genvar entry = 0; entry < NUM_JOBS; entry++) begin : g_job
    localparam logic [APB_ADDR_W-1:0] FIRST = JOB_BASE + APB_ADDR_W'(32 * entry);
    logic written_past;

    assign written_past = write_done_past_q && (paddr_past_q >= FIRST) &&
        (paddr_past_q < FIRST + 12'h014);

    a_job_by_write :
    assert property (job_table[entry] != job_table_past_q[entry] |-> written_past);
  end

  a_refused_write_keeps_state :
  assert property (refused_write_past_q |->
                   (job_table == job_table_past_q) && (irq_enable == irq_enable_past_q) &&
                   !regs_flush);

endmodule

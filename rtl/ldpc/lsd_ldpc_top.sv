// Layered LDPC decoder for the IEEE 802.11 LDPC codes
//
// The input unit frames jobs and copies each complete codeword into the next slot of a fixed
// rotation over NUM_CORES cores of two slots each. The dispatch unit keeps the rotation and the
// slot states, and the output unit sends the slots' hard decisions in the same rotation, so items
// leave in input order.
module lsd_ldpc_top
  import lsd_ldpc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk,
    input logic rst_n,

    // APB4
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

    // LLR stream
    input  logic                 s_axis_llr_tvalid,
    output logic                 s_axis_llr_tready,
    input  logic [IN_DATA_W-1:0] s_axis_llr_tdata,
    input  logic                 s_axis_llr_tlast,
    input  logic [IN_USER_W-1:0] s_axis_llr_tuser,

    // Decoded bits
    output logic                  m_axis_bits_tvalid,
    input  logic                  m_axis_bits_tready,
    output logic [OUT_DATA_W-1:0] m_axis_bits_tdata,
    output logic                  m_axis_bits_tlast,
    output logic [OUT_USER_W-1:0] m_axis_bits_tuser,

    output logic irq
);

  localparam int unsigned SLOT_W = 3;

  // Supported core counts. The slot number is three bits wide, and the rotation, the port
  // checker's limits and the tests cover one to four cores.
  if (NUM_CORES < 1 || NUM_CORES > 4) begin : g_num_cores_check
    $error("lsd_ldpc_top: NUM_CORES must be 1 to 4");
  end

  // Registers
  logic [JOB_W-1:0] input_regs_job;
  job_entry_t regs_input_entry;
  logic input_regs_framing_error;
  logic input_regs_config_error;
  logic input_regs_open;
  logic input_regs_holding;
  logic dispatch_regs_busy;
  logic output_regs_codeword;
  logic output_regs_criterion_fail;
  logic output_regs_job_end;
  logic output_regs_sending;
  logic regs_flush;

  // Fill side
  logic dispatch_input_free;
  logic [SLOT_W-1:0] dispatch_input_slot;
  logic input_dispatch_claim;
  item_meta_t input_dispatch_meta;

  // Cores
  logic [NUM_CORES-1:0] input_core_load_valid;
  logic input_core_load_slot;
  logic [COLUMN_W-1:0] input_core_load_column;
  llr_row_t input_core_load_row;
  logic [NUM_CORES-1:0] input_core_start_valid;
  logic input_core_start_slot;
  decode_cfg_t input_core_start_cfg;
  logic [NUM_CORES-1:0] core_dispatch_done_valid;
  logic [NUM_CORES-1:0] core_dispatch_done_slot;
  decode_status_t [NUM_CORES-1:0] core_dispatch_done_status;
  logic output_core_read_slot;
  logic [COLUMN_W-1:0] output_core_read_column;
  bit_rows_t [NUM_CORES-1:0] core_output_read_bits;

  // Output side
  logic dispatch_output_valid;
  logic [SLOT_W-1:0] dispatch_output_slot;
  item_meta_t dispatch_output_meta;
  decode_status_t dispatch_output_status;
  logic output_dispatch_release;
  logic output_dispatch_sending;

  lsd_ldpc_regs #(
      .NUM_CORES(NUM_CORES)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .paddr                     (paddr),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .input_regs_job            (input_regs_job),
      .regs_input_entry          (regs_input_entry),
      .input_regs_framing_error  (input_regs_framing_error),
      .input_regs_config_error   (input_regs_config_error),
      .input_regs_open           (input_regs_open),
      .input_regs_holding        (input_regs_holding),
      .dispatch_regs_busy        (dispatch_regs_busy),
      .output_regs_codeword      (output_regs_codeword),
      .output_regs_criterion_fail(output_regs_criterion_fail),
      .output_regs_job_end       (output_regs_job_end),
      .output_regs_sending       (output_regs_sending),
      .regs_flush                (regs_flush),
      .irq                       (irq)
  );

  lsd_ldpc_input #(
      .NUM_CORES(NUM_CORES)
  ) u_input (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_flush              (regs_flush),
      .s_axis_llr_tvalid       (s_axis_llr_tvalid),
      .s_axis_llr_tready       (s_axis_llr_tready),
      .s_axis_llr_tdata        (s_axis_llr_tdata),
      .s_axis_llr_tlast        (s_axis_llr_tlast),
      .s_axis_llr_tuser        (s_axis_llr_tuser),
      .input_regs_job          (input_regs_job),
      .regs_input_entry        (regs_input_entry),
      .input_regs_framing_error(input_regs_framing_error),
      .input_regs_config_error (input_regs_config_error),
      .input_regs_open         (input_regs_open),
      .input_regs_holding      (input_regs_holding),
      .dispatch_input_free     (dispatch_input_free),
      .dispatch_input_slot     (dispatch_input_slot),
      .input_dispatch_claim    (input_dispatch_claim),
      .input_dispatch_meta     (input_dispatch_meta),
      .input_core_load_valid   (input_core_load_valid),
      .input_core_load_slot    (input_core_load_slot),
      .input_core_load_column  (input_core_load_column),
      .input_core_load_row     (input_core_load_row),
      .input_core_start_valid  (input_core_start_valid),
      .input_core_start_slot   (input_core_start_slot),
      .input_core_start_cfg    (input_core_start_cfg)
  );

  lsd_ldpc_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) u_dispatch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dispatch_input_free      (dispatch_input_free),
      .dispatch_input_slot      (dispatch_input_slot),
      .input_dispatch_claim     (input_dispatch_claim),
      .input_dispatch_meta      (input_dispatch_meta),
      .core_dispatch_done_valid (core_dispatch_done_valid),
      .core_dispatch_done_slot  (core_dispatch_done_slot),
      .core_dispatch_done_status(core_dispatch_done_status),
      .dispatch_output_valid    (dispatch_output_valid),
      .dispatch_output_slot     (dispatch_output_slot),
      .dispatch_output_meta     (dispatch_output_meta),
      .dispatch_output_status   (dispatch_output_status),
      .output_dispatch_release  (output_dispatch_release),
      .output_dispatch_sending  (output_dispatch_sending),
      .dispatch_regs_busy       (dispatch_regs_busy),
      .regs_flush               (regs_flush)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    lsd_ldpc_core u_core (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .flush                    (regs_flush),
        .input_core_load_valid    (input_core_load_valid[c]),
        .input_core_load_slot     (input_core_load_slot),
        .input_core_load_column   (input_core_load_column),
        .input_core_load_row      (input_core_load_row),
        .input_core_start_valid   (input_core_start_valid[c]),
        .input_core_start_slot    (input_core_start_slot),
        .input_core_start_cfg     (input_core_start_cfg),
        .core_dispatch_done_valid (core_dispatch_done_valid[c]),
        .core_dispatch_done_slot  (core_dispatch_done_slot[c]),
        .core_dispatch_done_status(core_dispatch_done_status[c]),
        .output_core_read_slot    (output_core_read_slot),
        .output_core_read_column  (output_core_read_column),
        .core_output_read_bits    (core_output_read_bits[c])
    );
  end

  lsd_ldpc_output #(
      .NUM_CORES(NUM_CORES),
      .READ_ROWS(BITS_READ_ROWS)
  ) u_output (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .dispatch_output_valid     (dispatch_output_valid),
      .dispatch_output_slot      (dispatch_output_slot),
      .dispatch_output_meta      (dispatch_output_meta),
      .dispatch_output_status    (dispatch_output_status),
      .output_dispatch_release   (output_dispatch_release),
      .output_dispatch_sending   (output_dispatch_sending),
      .output_core_read_slot     (output_core_read_slot),
      .output_core_read_column   (output_core_read_column),
      .core_output_read_bits     (core_output_read_bits),
      .m_axis_bits_tvalid        (m_axis_bits_tvalid),
      .m_axis_bits_tready        (m_axis_bits_tready),
      .m_axis_bits_tdata         (m_axis_bits_tdata),
      .m_axis_bits_tlast         (m_axis_bits_tlast),
      .m_axis_bits_tuser         (m_axis_bits_tuser),
      .output_regs_codeword      (output_regs_codeword),
      .output_regs_criterion_fail(output_regs_criterion_fail),
      .output_regs_job_end       (output_regs_job_end),
      .output_regs_sending       (output_regs_sending),
      .regs_flush                (regs_flush)
  );

endmodule

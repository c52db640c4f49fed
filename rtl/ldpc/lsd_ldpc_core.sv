// Decoding core with two codeword slots: the layer sequencer and the datapath it drives
module lsd_ldpc_core
  import lsd_ldpc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          input_core_load_valid,
    input  logic                          input_core_load_slot,
    input  logic           [COLUMN_W-1:0] input_core_load_column,
    input  llr_row_t                      input_core_load_row,
    input  logic                          input_core_start_valid,
    input  logic                          input_core_start_slot,
    input  decode_cfg_t                   input_core_start_cfg,
    output logic                          core_dispatch_done_valid,
    output logic                          core_dispatch_done_slot,
    output decode_status_t                core_dispatch_done_status,
    input  logic                          output_core_read_slot,
    input  logic           [COLUMN_W-1:0] output_core_read_column,
    output bit_rows_t                     core_output_read_bits
);

  logic core_datapath_load_valid;
  logic core_datapath_load_slot;
  logic [COLUMN_W-1:0] core_datapath_load_column;
  llr_row_t core_datapath_load_row;
  logic seq_datapath_read_valid;
  read_issue_t seq_datapath_read;
  logic seq_datapath_write_valid;
  write_issue_t seq_datapath_write;
  logic datapath_seq_result_valid;
  iteration_result_t datapath_seq_result;

  // Load register. A load in the cycle of a flush is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_datapath_load_valid <= 1'b0;
    else core_datapath_load_valid <= input_core_load_valid && !flush;
  end

  always_ff @(posedge clk) begin
    if (input_core_load_valid) begin
      core_datapath_load_slot <= input_core_load_slot;
      core_datapath_load_column <= input_core_load_column;
      core_datapath_load_row <= input_core_load_row;
    end
  end

  // The sequencer registers the start itself, so the slot can issue in the next cycle
  lsd_ldpc_seq u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .core_seq_start_valid     (input_core_start_valid),
      .core_seq_start_slot      (input_core_start_slot),
      .core_seq_start_cfg       (input_core_start_cfg),
      .seq_datapath_read_valid  (seq_datapath_read_valid),
      .seq_datapath_read        (seq_datapath_read),
      .seq_datapath_write_valid (seq_datapath_write_valid),
      .seq_datapath_write       (seq_datapath_write),
      .datapath_seq_result_valid(datapath_seq_result_valid),
      .datapath_seq_result      (datapath_seq_result),
      .seq_core_done_valid      (core_dispatch_done_valid),
      .seq_core_done_slot       (core_dispatch_done_slot),
      .seq_core_done_status     (core_dispatch_done_status)
  );

  lsd_ldpc_datapath u_datapath (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .seq_datapath_read_valid  (seq_datapath_read_valid),
      .seq_datapath_read        (seq_datapath_read),
      .seq_datapath_write_valid (seq_datapath_write_valid),
      .seq_datapath_write       (seq_datapath_write),
      .datapath_seq_result_valid(datapath_seq_result_valid),
      .datapath_seq_result      (datapath_seq_result),
      .core_datapath_load_valid (core_datapath_load_valid),
      .core_datapath_load_slot  (core_datapath_load_slot),
      .core_datapath_load_column(core_datapath_load_column),
      .core_datapath_load_row   (core_datapath_load_row),
      .core_datapath_bits_slot  (output_core_read_slot),
      .core_datapath_bits_column(output_core_read_column),
      .datapath_core_bits       (core_output_read_bits)
  );

endmodule

// The sequencer with free inputs and a reset in the first cycle, for the mutant equivalence proofs
module lsd_ldpc_seq_env
  import lsd_ldpc_pkg::*;
(
    input  logic              clk,
    input  logic              flush,
    input  logic              start_valid,
    input  logic              start_slot,
    input  decode_cfg_t       start_cfg,
    input  logic              result_valid,
    input  iteration_result_t result,
    output logic              read_valid,
    output read_issue_t       read,
    output logic              write_valid,
    output write_issue_t      write,
    output logic              done_valid,
    output logic              done_slot,
    output decode_status_t    done_status
);

  // Reset held in the first cycle, so both copies leave the same reset
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  lsd_ldpc_seq u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .core_seq_start_valid     (start_valid),
      .core_seq_start_slot      (start_slot),
      .core_seq_start_cfg       (start_cfg),
      .seq_datapath_read_valid  (read_valid),
      .seq_datapath_read        (read),
      .seq_datapath_write_valid (write_valid),
      .seq_datapath_write       (write),
      .datapath_seq_result_valid(result_valid),
      .datapath_seq_result      (result),
      .seq_core_done_valid      (done_valid),
      .seq_core_done_slot       (done_slot),
      .seq_core_done_status     (done_status)
  );

  // A slot with reads left is active. A join that keeps the active bits apart needs this lemma,
  // because a slot can wait for its iteration result for any number of cycles.
  always_comb begin
    if (rst_n) assert ((u_seq.slot_reads_left_q & ~u_seq.slot_active_q) == '0);
  end

endmodule

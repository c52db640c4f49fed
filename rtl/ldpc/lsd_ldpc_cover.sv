// Cover points of the decoder's test plan, bound into the units that hold the events
/* verilator lint_off DECLFILENAME */

// Streams, flush and APB at the top level
module lsd_ldpc_top_cover
  import lsd_ldpc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_llr_tvalid,
    input logic                  s_axis_llr_tready,
    input logic                  m_axis_bits_tvalid,
    input logic                  m_axis_bits_tready,
    input logic                  m_axis_bits_tlast,
    input logic [OUT_USER_W-1:0] m_axis_bits_tuser,
    input logic                  regs_flush,
    input logic                  input_open,
    input logic                  input_holding,
    input logic                  apb_error,
    input logic                  irq
);

  // Only the flushed flag is covered
  /* verilator lint_off UNUSEDSIGNAL */
  out_user_t user;
  /* verilator lint_on UNUSEDSIGNAL */

  assign user = out_user_t'(m_axis_bits_tuser);

  input_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready);
  output_backpressure_c :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_bits_tvalid && !m_axis_bits_tready);
  output_flushed_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_bits_tvalid && m_axis_bits_tready && m_axis_bits_tlast && user.flushed);

  // Flush with a job open on the input, with a codeword held in the input buffer, and with a
  // beat presented that waits for tready
  flush_open_job_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && input_open);
  flush_holding_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && input_holding);
  flush_beat_waiting_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_flush && m_axis_bits_tvalid && !m_axis_bits_tready);

  apb_error_c :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error);
  irq_c :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

// Stream errors and rate matching, where the framing decides each beat
module lsd_ldpc_framing_cover (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic first,
    input logic last,
    input logic refused,
    input logic data_beat,
    input logic codeword_last_beat,
    input logic last_codeword,
    input logic marker_before,
    input logic before_config,
    input logic run_drop,
    input logic run_active,
    input logic job_start,
    input logic shorten,
    input logic shorten_extra,
    input logic puncture,
    input logic puncture_extra,
    input logic repeat_job,
    input logic repeat_extra,
    input logic to_buffer,
    input logic wrap,
    input logic repeating,
    input logic tvalid,
    input logic buffer_full,
    input logic short_hold,
    input logic queue_short
);

  // The error cases of the interface
  refused_entry_c :
  cover property (@(posedge clk) disable iff (!rst_n) decide && first && refused);
  early_tlast_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_beat && last && !(codeword_last_beat && last_codeword));
  missing_tlast_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_beat && codeword_last_beat && last_codeword && !last);
  first_inside_job_c :
  cover property (@(posedge clk) disable iff (!rst_n) marker_before && !before_config);
  first_ends_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n) marker_before && before_config);
  beat_outside_job_c :
  cover property (@(posedge clk) disable iff (!rst_n) run_drop && !run_active);

  // Rate matching modes of an accepted job, each with and without codewords that take one more
  shorten_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && shorten);
  shorten_extra_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && shorten_extra);
  puncture_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && puncture);
  puncture_extra_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && puncture_extra);
  repeat_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && repeat_job);
  repeat_extra_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && repeat_extra);
  repeat_wraps_again_c :
  cover property (@(posedge clk) disable iff (!rst_n) to_buffer && wrap && repeating);

  // Reasons for a refused beat
  buffer_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && buffer_full);
  short_job_hold_c :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && short_hold);
  queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && queue_short);

endmodule

// Slot states at a flush
module lsd_ldpc_dispatch_cover #(
    parameter int unsigned NUM_SLOTS = 4,
    parameter logic [1:0] FREE = 2'd0,
    parameter logic [1:0] CLAIMED = 2'd1,
    parameter logic [1:0] DONE = 2'd2,
    parameter logic [1:0] SENDING = 2'd3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      regs_flush,
    input logic [NUM_SLOTS-1:0][1:0] state
);

  logic [NUM_SLOTS-1:0] free;
  logic [NUM_SLOTS-1:0] claimed;
  logic [NUM_SLOTS-1:0] done;
  logic [NUM_SLOTS-1:0] sending;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      free[i] = state[i] == FREE;
      claimed[i] = state[i] == CLAIMED;
      done[i] = state[i] == DONE;
      sending[i] = state[i] == SENDING;
    end
  end

  flush_all_free_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && &free);
  flush_claimed_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && |claimed);
  flush_done_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && |done);
  flush_sending_c :
  cover property (@(posedge clk) disable iff (!rst_n) regs_flush && |sending);

endmodule

// Codes, limits, early termination, stalls and write phases in a core
module lsd_ldpc_seq_cover
  import lsd_ldpc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               start,
    input code_t              start_code,
    input logic  [ITER_W-1:0] start_limit,
    input logic               partner_active,
    input code_t              partner_code,
    input logic  [       1:0] active,
    input logic  [       1:0] waiting,
    input logic               done,
    input logic               final_iteration,
    input logic               early_check,
    input logic               criterion,
    input logic  [ITER_W-1:0] iterations,
    input logic               pending_stall,
    input logic               sets_stall,
    input logic               writing,
    input logic               write_release,
    input logic               write_start
);

  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= 1'b0;
    else release_q <= write_release && !flush;
  end

  // Every code started in a core
  code_648_1_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd0);
  code_648_2_3_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd1);
  code_648_3_4_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd2);
  code_648_5_6_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd3);
  code_1296_1_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd4);
  code_1296_2_3_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd5);
  code_1296_3_4_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd6);
  code_1296_5_6_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd7);
  code_1944_1_2_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd8);
  code_1944_2_3_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd9);
  code_1944_3_4_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd10);
  code_1944_5_6_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_code == 4'd11);

  // Iteration limits at both ends, and a codeword that runs all 15
  limit_1_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_limit == 4'd1);
  limit_15_c :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_limit == 4'd15);
  done_after_15_c :
  cover property (@(posedge clk) disable iff (!rst_n) done && iterations == 4'd15);

  // Early termination taken before the limit, and not taken at the limit
  early_stop_taken_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && early_check && criterion && !final_iteration);
  early_stop_not_taken_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && early_check && !criterion && final_iteration);
  early_stop_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(active & waiting));
  criterion_failed_off_c :
  cover property (@(posedge clk) disable iff (!rst_n) done && !early_check && !criterion);

  // Both slots decoding, and a start beside a codeword of another code
  both_slots_c :
  cover property (@(posedge clk) disable iff (!rst_n) &active);
  code_change_in_core_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && partner_active && partner_code != start_code);

  // A read held by a pending column, and a first read held by three state sets
  pending_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) pending_stall);
  sets_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) sets_stall);

  // A write phase that starts in the cycle after the previous one ended
  write_back_to_back_c :
  cover property (@(posedge clk) disable iff (!rst_n) release_q && write_start);

  flush_decoding_c :
  cover property (@(posedge clk) disable iff (!rst_n) flush && |active);
  flush_writing_c :
  cover property (@(posedge clk) disable iff (!rst_n) flush && writing);

endmodule

/* verilator lint_on DECLFILENAME */

`ifndef SYNTHESIS
bind lsd_ldpc_top lsd_ldpc_top_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_llr_tvalid (s_axis_llr_tvalid),
    .s_axis_llr_tready (s_axis_llr_tready),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .m_axis_bits_tready(m_axis_bits_tready),
    .m_axis_bits_tlast (m_axis_bits_tlast),
    .m_axis_bits_tuser (m_axis_bits_tuser),
    .regs_flush        (regs_flush),
    .input_open        (input_regs_open),
    .input_holding     (input_regs_holding),
    .apb_error         (psel && penable && pready && pslverr),
    .irq               (irq)
);

bind lsd_ldpc_framing lsd_ldpc_framing_cover u_framing_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .decide            (go),
    .first             (beat_s2.user.first),
    .last              (beat_s2.last),
    .refused           (refused_s2),
    .data_beat         (data_beat),
    .codeword_last_beat(codeword_last_beat),
    .last_codeword     (last_codeword),
    .marker_before     (marker_before),
    .before_config     (before_config),
    .run_drop          (run_drop),
    .run_active        (run_active_q),
    .job_start         (start_job && !refused_s2),
    .shorten           (entry_s2.shorten_base != '0),
    .shorten_extra     (entry_s2.shorten_extra != '0),
    .puncture          (entry_s2.puncture_base != '0),
    .puncture_extra    (entry_s2.puncture_extra != '0),
    .repeat_job        (entry_s2.repeat_base != '0),
    .repeat_extra      (entry_s2.repeat_extra != '0),
    .to_buffer         (to_buffer),
    .wrap              (wrap && wrap_lanes != '0),
    .repeating         (repeating),
    .tvalid            (s_axis_llr_tvalid),
    .buffer_full       (held_two),
    .short_hold        (short_hold),
    .queue_short       (!input_framing_beat_room)
);

bind lsd_ldpc_dispatch lsd_ldpc_dispatch_cover #(
    .NUM_SLOTS(NUM_SLOTS),
    .FREE     (SLOT_FREE),
    .CLAIMED  (SLOT_CLAIMED),
    .DONE     (SLOT_DONE),
    .SENDING  (SLOT_SENDING)
) u_dispatch_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .regs_flush(regs_flush),
    .state     (state_q)
);

bind lsd_ldpc_seq lsd_ldpc_seq_cover u_seq_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .start          (core_seq_start_valid),
    .start_code     (core_seq_start_cfg.code),
    .start_limit    (core_seq_start_cfg.limit),
    .partner_active (slot_active_q[!core_seq_start_slot]),
    .partner_code   (slot_cfg_q[!core_seq_start_slot].code),
    .active         (slot_active_q),
    .waiting        (slot_waiting_q),
    .done           (result_done),
    .final_iteration(event_now.final_iteration),
    .early_check    (event_now.early_check),
    .criterion      (result_criterion),
    .iterations     (slot_iteration_q[event_now.slot]),
    .pending_stall  (read_want && slot_pending_hit[read_slot]),
    .sets_stall     (read_want && read_first && sets_full),
    .writing        (writing_q),
    .write_release  (write_release),
    .write_start    (write_go && !writing_q)
);
`endif

// Proof wrapper of the item flow through the dispatch and output units of a one-core decoder. The
// input unit and the core are replaced by the protocol of their ports, with free timing, and every
// item carries its number in its job field, so order, loss and duplication show on the stream.
module lsd_ldpc_flow_formal
  import lsd_ldpc_pkg::*;
(
    input logic       clk,
    input logic       flush,
    input logic       claim_request,
    input item_meta_t claim_meta,
    input logic       copy_end,
    input logic       done_request,
    input logic       done_slot,
    input logic       done_criterion,
    input bit_rows_t  read_bits,
    input logic       tready
);

  localparam int unsigned NUM_CORES = 1;
  localparam int unsigned NUM_SLOTS = SLOTS_PER_CORE * NUM_CORES;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned BEAT_COUNT_W = 4;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Units
  logic dispatch_input_free;
  logic [SLOT_W-1:0] dispatch_input_slot;
  logic input_dispatch_claim;
  item_meta_t input_dispatch_meta;
  logic [NUM_CORES-1:0] core_dispatch_done_valid;
  logic [NUM_CORES-1:0] core_dispatch_done_slot;
  decode_status_t [NUM_CORES-1:0] core_dispatch_done_status;
  logic dispatch_output_valid;
  logic [SLOT_W-1:0] dispatch_output_slot;
  item_meta_t dispatch_output_meta;
  decode_status_t dispatch_output_status;
  logic output_dispatch_release;
  logic output_dispatch_sending;
  logic dispatch_regs_busy;
  logic output_core_read_slot;
  logic [COLUMN_W-1:0] output_core_read_column;
  logic m_axis_bits_tvalid;
  logic [OUT_DATA_W-1:0] m_axis_bits_tdata;
  logic m_axis_bits_tlast;
  logic [OUT_USER_W-1:0] m_axis_bits_tuser;
  logic output_regs_codeword;
  logic output_regs_criterion_fail;
  logic output_regs_job_end;
  logic output_regs_sending;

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
      .regs_flush               (flush)
  );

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
      .core_output_read_bits     (read_bits),
      .m_axis_bits_tvalid        (m_axis_bits_tvalid),
      .m_axis_bits_tready        (tready),
      .m_axis_bits_tdata         (m_axis_bits_tdata),
      .m_axis_bits_tlast         (m_axis_bits_tlast),
      .m_axis_bits_tuser         (m_axis_bits_tuser),
      .output_regs_codeword      (output_regs_codeword),
      .output_regs_criterion_fail(output_regs_criterion_fail),
      .output_regs_job_end       (output_regs_job_end),
      .output_regs_sending       (output_regs_sending),
      .regs_flush                (flush)
  );

  // Stream events
  out_user_t user;
  logic handshake;
  logic item_leaves;

  assign user = out_user_t'(m_axis_bits_tuser);
  assign handshake = m_axis_bits_tvalid && tready;
  assign item_leaves = handshake && m_axis_bits_tlast;

  // Item numbers. After a flush the numbering goes on past the dropped items, so a dropped item
  // that leaves anyway shows as out of order. Behind an item that survives the flush we take the
  // first number after it that the other slot's last item did not have, which keeps every number
  // in flight within three of the oldest.
  logic [JOB_W-1:0] issue_q;
  logic [JOB_W-1:0] expected_q;
  logic [JOB_W-1:0] resume_q;
  logic resume_pending_q;
  logic [COUNT_W-1:0] count_q;

  // Record of each slot, filled at the claim
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0][JOB_W-1:0] tag_q;
  logic [NUM_SLOTS-1:0] marker_q;
  logic [NUM_SLOTS-1:0] done_q;
  logic [NUM_SLOTS-1:0] criterion_q;

  // Input unit: one copy at a time, rows until copy_end, then the start
  logic claim;
  logic claim_slot;
  logic copy_active_q;
  logic copy_slot_q;
  logic load_valid;
  logic start_valid;

  assign claim = input_dispatch_claim && !flush;
  assign claim_slot = dispatch_input_slot >= SLOT_W'(NUM_CORES);
  assign input_dispatch_claim = claim_request;
  assign input_dispatch_meta = claim_meta;
  assign load_valid = copy_active_q && !copy_end && !flush;
  assign start_valid = copy_active_q && copy_end && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      copy_active_q <= 1'b0;
      copy_slot_q   <= 1'b0;
    end else if (claim && !claim_meta.marker) begin
      copy_active_q <= 1'b1;
      copy_slot_q   <= claim_slot;
    end else if (start_valid) begin
      copy_active_q <= 1'b0;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!claim_request && !done_request && !flush);
    end
    if (claim_request) begin
      assume (dispatch_input_free);
      assume (claim_meta.job == issue_q);
    end
    if (claim_request && !claim_meta.marker) begin
      assume (!copy_active_q || start_valid);
      assume (claim_meta.code.length != LENGTH_RESERVED);
      assume (claim_meta.info_bits != '0);
      assume (32'(claim_meta.info_bits) <= code_k(claim_meta.code));
    end
  end

  // Core: a slot decodes from its start to its done report, and a flush idles both. The status
  // carries the item's number so it can be followed to the last beat.
  logic [NUM_SLOTS-1:0] decoding_q;
  decode_status_t done_status;

  assign done_status = '{criterion: done_criterion, iterations: tag_q[done_slot]};
  assign core_dispatch_done_valid = done_request;
  assign core_dispatch_done_slot = done_slot;
  assign core_dispatch_done_status = done_status;

  always_comb begin
    if (done_request) begin
      assume (decoding_q[done_slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      decoding_q <= '0;
    end else begin
      if (done_request) decoding_q[done_slot] <= 1'b0;
      if (start_valid) decoding_q[copy_slot_q] <= 1'b1;
    end
  end

  // An item whose first beat has been presented is sent to its end whatever comes
  logic streaming_q;
  logic survivor;
  logic [BEAT_COUNT_W-1:0] beats_taken_q;

  assign survivor = (streaming_q || m_axis_bits_tvalid) && !item_leaves;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming_q   <= 1'b0;
      beats_taken_q <= '0;
    end else begin
      streaming_q <= survivor;
      if (item_leaves) beats_taken_q <= '0;
      else if (handshake) beats_taken_q <= beats_taken_q + 1'b1;
    end
  end

  // Oldest item still to leave
  logic head_found;
  logic head_slot;

  always_comb begin
    head_found = 1'b0;
    head_slot  = 1'b0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (held_q[slot] && tag_q[slot] == expected_q) begin
        head_found = 1'b1;
        head_slot  = 1'(slot);
      end
    end
  end

  logic [JOB_W-1:0] resume_next;

  assign resume_next = expected_q + ((tag_q[!head_slot] == expected_q + 1'b1) ? 4'd2 : 4'd1);

  // Bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      expected_q <= '0;
      resume_q <= '0;
      resume_pending_q <= 1'b0;
      count_q <= '0;
      held_q <= '0;
      tag_q <= '0;
      marker_q <= '0;
      done_q <= '0;
      criterion_q <= '0;
    end else if (flush) begin
      if (survivor) begin
        resume_q <= resume_next;
        issue_q <= resume_next;
        resume_pending_q <= 1'b1;
        count_q <= COUNT_W'(1);
        for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
          if (!head_found || head_slot != 1'(slot)) held_q[slot] <= 1'b0;
        end
      end else begin
        expected_q <= issue_q;
        resume_pending_q <= 1'b0;
        count_q <= '0;
        held_q <= '0;
      end
    end else begin
      if (claim) begin
        issue_q <= issue_q + 1'b1;
        held_q[claim_slot] <= 1'b1;
        tag_q[claim_slot] <= issue_q;
        marker_q[claim_slot] <= claim_meta.marker;
        done_q[claim_slot] <= claim_meta.marker;
        criterion_q[claim_slot] <= 1'b0;
      end
      if (done_request) begin
        done_q[done_slot] <= 1'b1;
        criterion_q[done_slot] <= done_criterion;
      end
      if (item_leaves) begin
        expected_q <= resume_pending_q ? resume_q : expected_q + 1'b1;
        resume_pending_q <= 1'b0;
        if (head_found) held_q[head_slot] <= 1'b0;
      end
      count_q <= count_q + COUNT_W'(claim) - COUNT_W'(item_leaves);
    end
  end

  // The slot that the output unit holds or takes in this cycle
  logic output_reading;
  logic output_slot;

  assign output_reading = u_output.active_q || u_output.accept;
  assign output_slot = u_output.active_q ? u_output.item_local_slot_q : u_output.offer_local_slot;

  // Order: every item that leaves is the oldest one still to leave, so none is lost, repeated
  // or passed, also across a flush
  order_a :
  assert property (@(posedge clk) !rst_n || !item_leaves ||
                   (count_q != '0 && user.job == expected_q));

  // Its status is the one its core reported, zero for a marker
  status_a :
  assert property (@(posedge clk) !rst_n || !item_leaves || !head_found ||
                   (user.iterations == (marker_q[head_slot] ? '0 : expected_q) &&
                    user.criterion == criterion_q[head_slot]));

  // A slot is offered to the input unit only when it holds no item
  free_empty_a :
  assert property (@(posedge clk) !rst_n || !dispatch_input_free ||
                   (dispatch_input_slot < SLOT_W'(NUM_SLOTS) && !held_q[claim_slot]));

  // No row is loaded and no start given into a slot that decodes or is read out
  load_idle_a :
  assert property (@(posedge clk) !rst_n || !(load_valid || start_valid) ||
                   (!decoding_q[copy_slot_q] && !(output_reading && output_slot == copy_slot_q)));

  // The output unit reads only the oldest item, and only once it is done
  read_done_a :
  assert property (@(posedge clk) !rst_n || !output_reading ||
                   (head_found && output_slot == head_slot && done_q[head_slot]));

  // The oldest item, once done, is offered to the output unit
  offer_a :
  assert property (@(posedge clk) !rst_n || !head_found || !done_q[head_slot] ||
                   (dispatch_output_valid && dispatch_output_meta.job == expected_q));

  // Lemmas for the induction. They tie the record to the dispatch unit's slot states, item data
  // and pointers, and to the output unit's item and beat registers.
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_CLAIMED = 2'd1;
  localparam logic [1:0] SLOT_DONE = 2'd2;
  localparam logic [1:0] SLOT_SENDING = 2'd3;

  logic [NUM_SLOTS-1:0][1:0] slot_state;
  item_meta_t [NUM_SLOTS-1:0] slot_meta;
  decode_status_t [NUM_SLOTS-1:0] slot_status;
  logic [SLOT_W-1:0] fill_pointer;
  logic [SLOT_W-1:0] output_pointer;
  logic head_pointer;
  logic [JOB_W-1:0] second_tag;
  out_user_t beat_user;
  logic slots_ok;

  assign slot_state = u_dispatch.state_q;
  assign slot_meta = u_dispatch.meta_q;
  assign slot_status = u_dispatch.status_q;
  assign fill_pointer = u_dispatch.fill_q;
  assign output_pointer = u_dispatch.output_q;
  assign head_pointer = output_pointer[0];
  assign second_tag = resume_pending_q ? resume_q : expected_q + 1'b1;
  assign beat_user = out_user_t'(u_output.tuser_q);

  always_comb begin
    slots_ok = 1'b1;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (held_q[slot] != (slot_state[slot] != SLOT_FREE)) slots_ok = 1'b0;
      if (held_q[slot]) begin
        if (slot_meta[slot].job != tag_q[slot] || slot_meta[slot].marker != marker_q[slot])
          slots_ok = 1'b0;
        if (done_q[slot] != (slot_state[slot] == SLOT_DONE || slot_state[slot] == SLOT_SENDING))
          slots_ok = 1'b0;
        if (done_q[slot] && (slot_status[slot].criterion != criterion_q[slot] ||
                             slot_status[slot].iterations != (marker_q[slot] ? '0 : tag_q[slot])))
          slots_ok = 1'b0;
        if (marker_q[slot] && !done_q[slot]) slots_ok = 1'b0;
      end
      if ((slot_state[slot] == SLOT_CLAIMED) !=
          ((copy_active_q && copy_slot_q == 1'(slot)) || decoding_q[slot]))
        slots_ok = 1'b0;
      if (copy_active_q && copy_slot_q == 1'(slot) && decoding_q[slot]) slots_ok = 1'b0;
      if (slot_state[slot] == SLOT_SENDING && (head_pointer != 1'(slot) || !u_output.started_q))
        slots_ok = 1'b0;
    end
  end

  slots_a :
  assert property (@(posedge clk) !rst_n || slots_ok);

  pointers_a :
  assert property (@(posedge clk) !rst_n ||
                   (fill_pointer < SLOT_W'(NUM_SLOTS) && output_pointer < SLOT_W'(NUM_SLOTS) &&
                    fill_pointer[0] == head_pointer + 1'(count_q) &&
                    count_q == COUNT_W'(held_q[0]) + COUNT_W'(held_q[1])));

  numbers_a :
  assert property (@(posedge clk) !rst_n ||
                   (count_q == '0 ? (issue_q == expected_q && !resume_pending_q) :
                    (held_q[head_pointer] && tag_q[head_pointer] == expected_q &&
                     (count_q == COUNT_W'(1) ? issue_q == second_tag :
                      (tag_q[!head_pointer] == second_tag && issue_q == second_tag + 1'b1)))));

  resume_a :
  assert property (@(posedge clk) !rst_n || !resume_pending_q ||
                   (count_q != '0 && u_output.started_q &&
                    (resume_q == expected_q + 4'd1 || resume_q == expected_q + 4'd2)));

  output_item_a :
  assert property (@(posedge clk) !rst_n || !u_output.active_q ||
                   (held_q[head_pointer] && done_q[head_pointer] &&
                    u_output.item_local_slot_q == head_pointer &&
                    u_output.item_meta_q.job == expected_q &&
                    u_output.item_meta_q.marker == marker_q[head_pointer] &&
                    u_output.item_status_q.iterations ==
                    (marker_q[head_pointer] ? '0 : expected_q) &&
                    u_output.item_status_q.criterion == criterion_q[head_pointer]));

  output_started_a :
  assert property (@(posedge clk) !rst_n ||
                   ((!u_output.started_q || u_output.active_q) &&
                    (!u_output.tvalid_q || u_output.started_q) &&
                    (u_output.started_q == (streaming_q || u_output.tvalid_q)) &&
                    !(u_output.tvalid_q && u_output.tlast_q && u_output.forming_q)));

  output_beat_a :
  assert property (@(posedge clk) !rst_n || !u_output.tvalid_q ||
                   (beat_user.job == u_output.item_meta_q.job &&
                    (!u_output.tlast_q ||
                     (beat_user.iterations == u_output.item_status_q.iterations &&
                      beat_user.criterion == u_output.item_status_q.criterion))));

  // Reach
  both_busy_c :
  cover property (@(posedge clk) rst_n && held_q == '1 && decoding_q != '0 && done_q != '0);

  backpressure_c :
  cover property (@(posedge clk) rst_n && m_axis_bits_tvalid && !tready && held_q == '1 &&
                  !dispatch_input_free);

  flush_mid_codeword_c :
  cover property (@(posedge clk) rst_n && flush && beats_taken_q != '0 && !m_axis_bits_tlast);

  logic freed_q;
  logic freed_slot_q;

  always_ff @(posedge clk) begin
    freed_q <= rst_n && item_leaves && head_found && !flush;
    freed_slot_q <= head_slot;
  end

  claim_on_free_c :
  cover property (@(posedge clk) rst_n && freed_q && claim && claim_slot == freed_slot_q &&
                  held_q[!freed_slot_q]);

  kept_leaves_c :
  cover property (@(posedge clk) rst_n && item_leaves && resume_pending_q);

  logic kept_left_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      kept_left_q <= 1'b0;
    end else if (item_leaves && resume_pending_q) begin
      kept_left_q <= 1'b1;
    end
  end

  resumed_c :
  cover property (@(posedge clk) rst_n && item_leaves && kept_left_q);

endmodule

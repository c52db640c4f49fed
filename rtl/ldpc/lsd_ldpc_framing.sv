// Input job framing, the stream's error rules and the position of every LLR in the buffer
//
// Beats move through three stages, one a cycle, while the rate-match unit works out the lengths
// of the job beside them, so a job's first beat meets its lengths in the last stage. There every
// beat is decided: it goes to the buffer, is dropped, or ends the job with a marker. A beat that
// goes to the buffer also gets its place there. The buffer keeps each codeword in transmitted
// order as rows of 81 LLRs, so a beat lands at one offset and runs on into the next row, except
// where the transmitted word ends and the repetition starts again from its first LLR. Beats are
// refused while two complete codewords are held, while the item queue lacks room for the items
// that the beats in flight and one more beat can add, and in a job whose codewords may be three
// beats or shorter, which keeps one beat in flight at a time.
module lsd_ldpc_framing
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned OFFSET_W = 7,
    localparam int unsigned LANE_W   = 6,
    localparam int unsigned TOTAL_W  = COUNT_W + 1,
    localparam int unsigned LENGTH_W = BIT_INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic regs_flush,

    // LLR stream
    input  logic                 s_axis_llr_tvalid,
    output logic                 s_axis_llr_tready,
    input  logic [IN_DATA_W-1:0] s_axis_llr_tdata,
    input  logic                 s_axis_llr_tlast,
    input  logic [IN_USER_W-1:0] s_axis_llr_tuser,

    // Job table and registers
    output logic       [JOB_W-1:0] input_regs_job,
    input  job_entry_t             regs_input_entry,
    output logic                   input_regs_framing_error,
    output logic                   input_regs_config_error,
    output logic                   input_regs_open,

    // Decided beats and items to the buffer
    output logic                          framing_buffer_token,
    output logic                          framing_buffer_valid,
    output logic                          framing_buffer_first,
    output logic                          framing_buffer_last,
    output logic                          framing_buffer_abort,
    output logic        [   OFFSET_W-1:0] framing_buffer_offset,
    output logic        [   OFFSET_W-1:0] framing_buffer_end,
    output logic        [     LANE_W-1:0] framing_buffer_wrap_lanes,
    output logic        [   COLUMN_W-1:0] framing_buffer_row,
    output logic                          framing_buffer_repeat,
    output logic                          framing_buffer_advance,
    output logic                          framing_buffer_wrap,
    output logic        [  IN_DATA_W-1:0] framing_buffer_data,
    output logic        [  IN_DATA_W-1:0] framing_buffer_wrap_data,
    output logic        [BIT_INDEX_W-1:0] framing_buffer_info_length,
    output logic        [BIT_INDEX_W-1:0] framing_buffer_parity_length,
    output item_meta_t                    framing_buffer_meta,
    output decode_cfg_t                   framing_buffer_cfg,
    output logic                          framing_buffer_marker_before,
    output item_meta_t                    framing_buffer_before_meta,
    output logic                          framing_buffer_marker_after,
    output item_meta_t                    framing_buffer_after_meta,
    input  logic                          buffer_framing_busy,
    input  logic                          buffer_framing_full,
    input  logic                          buffer_framing_one_full,

    // Item queue room
    input  logic       input_framing_marker_room,
    input  logic       input_framing_beat_room,
    output logic [1:0] framing_input_items,
    output logic [2:0] framing_input_pending
);

  localparam int unsigned ROTATE_W = 5;
  localparam logic [COUNT_W-1:0] SHORT_LIMIT = COUNT_W'(3 * IN_LANES + 1);
  localparam logic [OFFSET_W-1:0] ROW_LANES = OFFSET_W'(Z_MAX);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_DATA,
    STATE_DRAIN,
    STATE_REFUSED
  } state_e;

  typedef struct packed {
    logic [IN_DATA_W-1:0] data;
    logic                 last;
    in_user_t             user;
    logic                 short_job;
  } beat_t;

  // Beat pipeline
  logic valid_s0;
  logic valid_s1;
  logic valid_s2;
  beat_t beat_s0;
  beat_t beat_s1;
  beat_t beat_s2;
  job_entry_t entry_s0;
  in_user_t user;
  code_t entry_code;
  logic [COUNT_W-1:0] entry_info_bits;
  logic [COUNT_W-1:0] entry_parity_bits;
  logic entry_short;
  logic port_short_q;
  logic [1:0] open_beats;
  logic open_beat_s2;
  logic open_beat_s1;
  logic open_beat_s0;
  logic open_ends_s2;
  logic open_ends_s1;
  logic open_complete;
  logic short_hold;
  logic held_two;
  logic accept;
  logic out_of_reset_q;
  logic stall;
  logic move;
  logic go;

  // Items of the beats in flight, in the order s2, s1, s0 and the beat taken in this cycle: the
  // job is open before the beat, the open codeword can still end at it, and its beats before it
  localparam int unsigned FLIGHT = 4;
  logic [FLIGHT-1:0] flight_valid;
  logic [FLIGHT-1:0] flight_first;
  logic [FLIGHT-1:0] flight_last;
  logic [FLIGHT-1:0] flight_open;
  logic [FLIGHT-1:0] flight_chain;
  logic [FLIGHT-1:0][1:0] flight_position;
  logic [FLIGHT-1:0] flight_ends;
  logic [FLIGHT-1:0][1:0] flight_items;

  // Job lengths at the decision stage. The bases of the entry are only read through the lengths.
  /* verilator lint_off UNUSEDSIGNAL */
  job_entry_t entry_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic refused_s2;
  logic [1:0][BIT_INDEX_W-1:0] info_s2;
  logic [1:0][BIT_INDEX_W-1:0] parity_s2;
  logic [1:0][1:0][LENGTH_W-1:0] pass_s2;
  logic [1:0][2:0][TOTAL_W-1:0] total_s2;
  logic [1:0][2:0] single_s2;
  logic [1:0][2:0] double_s2;

  // Job
  state_e state_q;
  state_e state_d;
  logic [JOB_W-1:0] job_q;
  code_t code_q;
  code_t code_s2;
  logic run_active_q;

  // Codewords of the job
  logic extra_shorten_q;
  logic extra_puncture_q;
  logic extra_repeat_q;
  logic [COUNT_W-1:0] next_index_q;
  logic [COUNT_W-1:0] codewords_left_q;
  logic last_codeword_q;
  logic extra_shorten;
  logic extra_puncture;
  logic extra_repeat;
  logic [COUNT_W-1:0] next_index;
  logic [COUNT_W-1:0] codewords_left;
  logic last_codeword;
  logic [TOTAL_W-1:0] total;
  logic single;
  logic double;

  // Beats of the codeword
  logic codeword_active_q;
  logic last_beat_q;
  logic [TOTAL_W-1:0] remaining_q;
  logic [LANE_W-1:0] last_lanes_q;
  logic [BIT_INDEX_W-1:0] info_length_q;
  logic active;
  logic codeword_last_beat;
  logic [LANE_W-1:0] lanes;
  logic [LANE_W-1:0] start_lanes;

  // Position in the buffer
  logic [OFFSET_W-1:0] offset_q;
  logic [COLUMN_W-1:0] row_q;
  logic [LENGTH_W-1:0] pass_left_q;
  logic [LENGTH_W-1:0] pass_q;
  logic repeat_q;
  logic [OFFSET_W-1:0] offset;
  logic [COLUMN_W-1:0] row;
  logic [LENGTH_W-1:0] pass_left;
  logic [LENGTH_W-1:0] pass_length;
  logic repeating;
  logic [LANE_W-1:0] take;
  logic [LANE_W-1:0] wrap_lanes;
  logic wrap;
  logic [OFFSET_W-1:0] end_lane;
  logic advance;
  llr_t [IN_LANES-1:0] beat_lanes;

  // Decisions of the cycle
  logic start_job;
  logic data_beat;
  logic to_buffer;
  logic codeword_start;
  logic codeword_end;
  logic abort;
  logic marker_before;
  logic before_config;
  logic marker_after;
  logic after_framing;
  logic after_config;
  logic count_before;
  logic count_main;
  logic count_config;
  logic run_drop;

  // Framing error pulses, up to two a beat, and the configuration error pulse
  logic [1:0] framing_pending_q;
  logic [2:0] framing_total;
  logic framing_error_q;
  logic config_error_q;

  // Stream handshake, held while the decided beat waits for a free half or for queue room. A beat
  // is taken only while the queue has room for the items that wait for their slots, those of every
  // beat in flight and three more, so a beat never waits for queue room.
  assign stall = valid_s2 && ((buffer_framing_busy && !codeword_active_q) ||
      !input_framing_marker_room);
  assign move = !stall;
  assign go = valid_s2 && move;
  assign s_axis_llr_tready = out_of_reset_q && !regs_flush && move && !held_two && !short_hold &&
      input_framing_beat_room;
  assign accept = s_axis_llr_tvalid && s_axis_llr_tready;

  // Items that the beats in flight will add when they are decided, found before from their flags,
  // the job state and the LLRs left in the open codeword.
  // In a job whose codewords are four beats or longer, a beat with the first flag adds a marker
  // before it when a job is open and one after it with tlast, and cannot end a codeword of its own.
  // Any other beat adds nothing outside a job, and inside one a marker after it with tlast and its
  // codeword when it is the last beat of the open codeword, but no marker after the job's last
  // codeword. Only the open codeword can end among the beats in flight. A beat of a job of short
  // codewords is not found exactly, but no other beat is taken while it is in flight, and once it
  // is decided its own items count.
  assign flight_valid = {accept, valid_s0, valid_s1, valid_s2};
  assign flight_first = {user.first, beat_s0.user.first, beat_s1.user.first, beat_s2.user.first};
  assign flight_last = {s_axis_llr_tlast, beat_s0.last, beat_s1.last, beat_s2.last};
  assign flight_open[0] = state_q != STATE_IDLE;
  assign flight_chain[0] = codeword_active_q;
  assign flight_position[0] = '0;

  for (genvar i = 0; i < FLIGHT; i++) begin : g_flight
    assign flight_ends[i] = flight_chain[i] && flight_valid[i] && !flight_first[i] &&
        (remaining_q > TOTAL_W'(flight_position[i]) * TOTAL_W'(IN_LANES)) &&
        (remaining_q <= (TOTAL_W'(flight_position[i]) + TOTAL_W'(1)) * TOTAL_W'(IN_LANES));
    assign flight_items[i] = !flight_valid[i] ? 2'd0 :
        flight_first[i] ? 2'(flight_open[i]) + 2'(flight_last[i]) : !flight_open[i] ? 2'd0 :
        2'(flight_last[i]) + 2'(flight_ends[i]) -
        2'(flight_ends[i] && flight_last[i] && last_codeword_q);
    if (i + 1 < FLIGHT) begin : g_next
      assign flight_open[i+1] = flight_valid[i] ?
          !flight_last[i] && (flight_first[i] || flight_open[i]) : flight_open[i];
      assign flight_chain[i+1] = flight_chain[i] &&
          !(flight_valid[i] && (flight_first[i] || flight_last[i] || flight_ends[i]));
      assign flight_position[i+1] = flight_position[i] + 2'(flight_valid[i]);
    end
  end

  // In the next cycle. A beat decided in this cycle counts by the items it adds.
  assign framing_input_pending = move ?
      3'(flight_items[1]) + 3'(flight_items[2]) + 3'(flight_items[3]) :
      3'(flight_items[0]) + 3'(flight_items[1]) + 3'(flight_items[2]);

  // Beats of the open codeword already taken but not yet decided, oldest first. A first flag ends
  // the codeword and tlast ends the count, because the codeword cannot go on past either.
  assign open_beat_s2 = valid_s2 && !beat_s2.user.first;
  assign open_ends_s2 = (valid_s2 && beat_s2.user.first) || (open_beat_s2 && beat_s2.last);
  assign open_beat_s1 = !open_ends_s2 && valid_s1 && !beat_s1.user.first;
  assign open_ends_s1 = open_ends_s2 || (valid_s1 && beat_s1.user.first) ||
      (open_beat_s1 && beat_s1.last);
  assign open_beat_s0 = !open_ends_s1 && valid_s0 && !beat_s0.user.first;
  assign open_beats = 2'(open_beat_s2) + 2'(open_beat_s1) + 2'(open_beat_s0);
  assign open_complete = codeword_active_q &&
      ((open_beats >= 2'd1 && remaining_q <= TOTAL_W'(IN_LANES)) ||
       (open_beats >= 2'd2 && remaining_q <= TOTAL_W'(2 * IN_LANES)) ||
       (open_beats == 2'd3 && remaining_q <= TOTAL_W'(3 * IN_LANES)));

  // Two complete codewords are held once the open codeword's last beat has been taken while the
  // other half is full, even before that beat is decided
  assign held_two = buffer_framing_full || (buffer_framing_one_full && open_complete);

  // A codeword of up to three beats could be taken whole before its first beat is decided, and it
  // would then wait for a half beyond C_in. So a job whose codewords may be that short has one beat
  // in flight at a time.
  assign short_hold = (port_short_q || (valid_s0 && beat_s0.short_job) ||
      (valid_s1 && beat_s1.short_job) || (valid_s2 && beat_s2.short_job)) &&
      (valid_s0 || valid_s1 || valid_s2);

  // The entry is read in the cycle of the first beat's handshake. A codeword of at most 96 LLRs
  // keeps at most 96 information and 96 parity LLRs, which needs base counts of at least k - 97
  // shortened and n - k - 97 punctured bits.
  assign user = in_user_t'(s_axis_llr_tuser);
  assign input_regs_job = user.job;
  assign entry_code = '{length: regs_input_entry.length, rate: regs_input_entry.rate};
  assign entry_info_bits = COUNT_W'(code_k(entry_code));
  assign entry_parity_bits = COUNT_W'(code_n(entry_code) - code_k(entry_code));
  assign entry_short = (regs_input_entry.shorten_base >= entry_info_bits - SHORT_LIMIT) &&
      (regs_input_entry.puncture_base >= entry_parity_bits - SHORT_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_short_q <= 1'b0;
    else if (regs_flush) port_short_q <= 1'b0;
    else if (accept && user.first) port_short_q <= entry_short;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (regs_flush) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (move) begin
      valid_s0 <= accept;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_s0.data <= s_axis_llr_tdata;
      beat_s0.last <= s_axis_llr_tlast;
      beat_s0.user <= user;
      beat_s0.short_job <= user.first ? entry_short : port_short_q;
    end
    if (accept && user.first) entry_s0 <= regs_input_entry;
    if (move) begin
      beat_s1 <= beat_s0;
      beat_s2 <= beat_s1;
    end
  end

  lsd_ldpc_rate_match u_rate_match (
      .clk                    (clk),
      .framing_rate_load_s1   (move && valid_s0 && beat_s0.user.first),
      .framing_rate_entry_s0  (entry_s0),
      .framing_rate_load_s2   (move && valid_s1 && beat_s1.user.first),
      .rate_framing_entry_s2  (entry_s2),
      .rate_framing_refused_s2(refused_s2),
      .rate_framing_info_s2   (info_s2),
      .rate_framing_parity_s2 (parity_s2),
      .rate_framing_pass_s2   (pass_s2),
      .rate_framing_total_s2  (total_s2),
      .rate_framing_single_s2 (single_s2),
      .rate_framing_double_s2 (double_s2)
  );

  assign code_s2 = '{length: entry_s2.length, rate: entry_s2.rate};

  // Codeword counts, the open job's or those of a job that starts with this beat
  assign extra_shorten = start_job ? entry_s2.shorten_extra != '0 : extra_shorten_q;
  assign extra_puncture = start_job ? entry_s2.puncture_extra != '0 : extra_puncture_q;
  assign extra_repeat = start_job ? entry_s2.repeat_extra != '0 : extra_repeat_q;
  assign next_index = start_job ? COUNT_W'(1) : next_index_q;
  assign codewords_left = start_job ? entry_s2.codewords : codewords_left_q;
  assign last_codeword = start_job ? entry_s2.codewords == COUNT_W'(1) : last_codeword_q;
  assign total = extra_puncture ? total_s2[extra_shorten][1] :
      extra_repeat ? total_s2[extra_shorten][2] : total_s2[extra_shorten][0];
  assign single = extra_puncture ? single_s2[extra_shorten][1] :
      extra_repeat ? single_s2[extra_shorten][2] : single_s2[extra_shorten][0];
  assign double = extra_puncture ? double_s2[extra_shorten][1] :
      extra_repeat ? double_s2[extra_shorten][2] : double_s2[extra_shorten][0];

  // Beats of the codeword
  assign active = codeword_active_q && !start_job;
  assign codeword_last_beat = active ? last_beat_q : single;
  assign start_lanes = (total[4:0] == '0) ? LANE_W'(IN_LANES) : LANE_W'(total[4:0]);
  assign lanes = !codeword_last_beat ? LANE_W'(IN_LANES) : active ? last_lanes_q : start_lanes;

  // Beat decisions
  always_comb begin
    state_d = state_q;
    start_job = 1'b0;
    data_beat = 1'b0;
    abort = 1'b0;
    marker_before = 1'b0;
    before_config = 1'b0;
    marker_after = 1'b0;
    after_framing = 1'b0;
    after_config = 1'b0;
    count_before = 1'b0;
    count_main = 1'b0;
    count_config = 1'b0;
    run_drop = 1'b0;
    to_buffer = 1'b0;

    if (go) begin
      if (beat_s2.user.first) begin
        // A first flag ends the open job as if the previous beat had carried tlast
        unique case (state_q)
          STATE_DATA: begin
            abort = codeword_active_q;
            marker_before = 1'b1;
            count_before = 1'b1;
          end
          STATE_DRAIN: marker_before = 1'b1;
          STATE_REFUSED: begin
            marker_before = 1'b1;
            before_config = 1'b1;
            count_before  = 1'b1;
          end
          default: ;
        endcase
        start_job = 1'b1;
        if (refused_s2) begin
          count_config = 1'b1;
          state_d = STATE_REFUSED;
          if (beat_s2.last) begin
            marker_after = 1'b1;
            after_config = 1'b1;
            state_d = STATE_IDLE;
          end
        end else begin
          state_d   = STATE_DATA;
          data_beat = 1'b1;
        end
      end else begin
        unique case (state_q)
          STATE_IDLE: run_drop = 1'b1;
          STATE_DATA: data_beat = 1'b1;
          STATE_DRAIN: begin
            if (beat_s2.last) begin
              marker_after = 1'b1;
              after_framing = 1'b1;
              state_d = STATE_IDLE;
            end
          end
          default: begin
            if (beat_s2.last) begin
              marker_after = 1'b1;
              after_config = 1'b1;
              state_d = STATE_IDLE;
            end
          end
        endcase
        count_main = run_drop && !run_active_q;
      end

      if (data_beat) begin
        if (beat_s2.last && !codeword_last_beat) begin
          abort = abort || active;
          marker_after = 1'b1;
          after_framing = 1'b1;
          count_main = 1'b1;
          state_d = STATE_IDLE;
        end else begin
          to_buffer = 1'b1;
          if (codeword_last_beat) begin
            if (last_codeword) begin
              count_main = !beat_s2.last;
              state_d = beat_s2.last ? STATE_IDLE : STATE_DRAIN;
            end else if (beat_s2.last) begin
              count_main = 1'b1;
              marker_after = 1'b1;
              after_framing = 1'b1;
              state_d = STATE_IDLE;
            end
          end
        end
      end
    end
  end

  assign codeword_start = to_buffer && !active;
  assign codeword_end   = to_buffer && codeword_last_beat;

  // Job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      run_active_q <= 1'b0;
    end else if (regs_flush) begin
      state_q <= STATE_IDLE;
      run_active_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_job) run_active_q <= 1'b0;
      else if (run_drop) run_active_q <= !beat_s2.last;
    end
  end

  always_ff @(posedge clk) begin
    if (start_job) begin
      job_q  <= beat_s2.user.job;
      code_q <= code_s2;
    end
  end

  // Codeword counts. The extra bits of the next codeword are found when this one ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra_shorten_q <= 1'b0;
      extra_puncture_q <= 1'b0;
      extra_repeat_q <= 1'b0;
      next_index_q <= '0;
      codewords_left_q <= '0;
      last_codeword_q <= 1'b0;
    end else if (codeword_end) begin
      extra_shorten_q <= next_index < entry_s2.shorten_extra;
      extra_puncture_q <= next_index < entry_s2.puncture_extra;
      extra_repeat_q <= next_index < entry_s2.repeat_extra;
      next_index_q <= next_index + COUNT_W'(1);
      codewords_left_q <= codewords_left - COUNT_W'(1);
      last_codeword_q <= codewords_left == COUNT_W'(2);
    end else if (start_job) begin
      extra_shorten_q <= extra_shorten;
      extra_puncture_q <= extra_puncture;
      extra_repeat_q <= extra_repeat;
      next_index_q <= next_index;
      codewords_left_q <= codewords_left;
      last_codeword_q <= last_codeword;
    end
  end

  // Beats of the codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codeword_active_q <= 1'b0;
    end else if (regs_flush) begin
      codeword_active_q <= 1'b0;
    end else if (to_buffer) begin
      codeword_active_q <= !codeword_last_beat;
    end else if (abort || start_job) begin
      codeword_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (codeword_start) begin
      remaining_q   <= total - TOTAL_W'(IN_LANES);
      last_beat_q   <= double;
      last_lanes_q  <= start_lanes;
      info_length_q <= info_s2[extra_shorten];
    end else if (to_buffer) begin
      remaining_q <= remaining_q - TOTAL_W'(IN_LANES);
      last_beat_q <= remaining_q <= TOTAL_W'(2 * IN_LANES);
    end
  end

  // Position of the beat's first LLR: row, offset in the row and LLRs left before the
  // transmitted word ends. The LLRs past that end start again at row 0 as repetition.
  assign offset = codeword_start ? '0 : offset_q;
  assign row = codeword_start ? '0 : row_q;
  assign pass_length = codeword_start ? pass_s2[extra_shorten][extra_puncture] : pass_q;
  assign pass_left = codeword_start ? pass_length : pass_left_q;
  assign repeating = codeword_start ? 1'b0 : repeat_q;
  assign wrap = pass_left <= LENGTH_W'(lanes);
  assign take = wrap ? LANE_W'(pass_left) : lanes;
  assign wrap_lanes = lanes - take;
  assign end_lane = offset + OFFSET_W'(take);
  assign advance = end_lane >= ROW_LANES;

  always_ff @(posedge clk) begin
    if (to_buffer) begin
      pass_q <= pass_length;
      if (wrap) begin
        offset_q <= OFFSET_W'(wrap_lanes);
        row_q <= '0;
        pass_left_q <= pass_length - LENGTH_W'(wrap_lanes);
        repeat_q <= 1'b1;
      end else begin
        offset_q <= advance ? end_lane - ROW_LANES : end_lane;
        row_q <= advance ? row + COLUMN_W'(1) : row;
        pass_left_q <= pass_left - LENGTH_W'(take);
        repeat_q <= repeating;
      end
    end
  end

  // An input of -128 is read as -127
  for (genvar i = 0; i < IN_LANES; i++) begin : g_clamp
    llr_t value;
    assign value = beat_s2.data[i*LLR_W+:LLR_W];
    assign beat_lanes[i] = (value == llr_t'(-128)) ? llr_t'(-LLR_MAX) : value;
  end

  // Lane placement: row lane j takes beat lane (j - offset) mod 32, and lane j of the restarted
  // word takes beat lane (j + take) mod 32
  assign framing_buffer_data = IN_DATA_W'({beat_lanes, beat_lanes} >>
      (int'(ROTATE_W'(-offset)) * LLR_W));
  assign framing_buffer_wrap_data = IN_DATA_W'({beat_lanes, beat_lanes} >>
      (int'(ROTATE_W'(pass_left)) * LLR_W));

  // To the buffer
  assign framing_buffer_token = go;
  assign framing_buffer_valid = to_buffer;
  assign framing_buffer_first = codeword_start;
  assign framing_buffer_last = codeword_end;
  assign framing_buffer_abort = abort;
  assign framing_buffer_offset = offset;
  assign framing_buffer_end = end_lane;
  assign framing_buffer_wrap_lanes = wrap ? wrap_lanes : '0;
  assign framing_buffer_row = row;
  assign framing_buffer_repeat = repeating;
  assign framing_buffer_advance = advance && !wrap;
  assign framing_buffer_wrap = wrap;
  assign framing_buffer_info_length = info_s2[extra_shorten];
  assign framing_buffer_parity_length = parity_s2[extra_puncture];

  always_comb begin
    framing_buffer_meta = '0;
    framing_buffer_meta.job = start_job ? beat_s2.user.job : job_q;
    framing_buffer_meta.code = start_job ? code_s2 : code_q;
    framing_buffer_meta.info_bits = active ? info_length_q : info_s2[extra_shorten];
    framing_buffer_meta.end_of_job = last_codeword && beat_s2.last;
  end

  assign framing_buffer_cfg = '{
          code: code_s2,
          limit: entry_s2.limit,
          early_stop: entry_s2.early_stop
      };

  // Markers: one that ends the previous job before this beat, and one after it
  assign framing_buffer_marker_before = marker_before;
  assign framing_buffer_marker_after = marker_after;

  always_comb begin
    framing_buffer_before_meta = '0;
    framing_buffer_before_meta.job = job_q;
    framing_buffer_before_meta.code = code_q;
    framing_buffer_before_meta.marker = 1'b1;
    framing_buffer_before_meta.end_of_job = 1'b1;
    framing_buffer_before_meta.framing_error = 1'b1;
    framing_buffer_before_meta.config_error = before_config;

    framing_buffer_after_meta = '0;
    framing_buffer_after_meta.job = start_job ? beat_s2.user.job : job_q;
    framing_buffer_after_meta.code = start_job ? code_s2 : code_q;
    framing_buffer_after_meta.marker = 1'b1;
    framing_buffer_after_meta.end_of_job = 1'b1;
    framing_buffer_after_meta.framing_error = after_framing;
    framing_buffer_after_meta.config_error = after_config;
  end

  assign framing_input_items = 2'(marker_before) + 2'(codeword_end) + 2'(marker_after);

  // Counters and status. A beat can count two framing errors, the second goes out a cycle later.
  assign framing_total = 3'(framing_pending_q) + 3'(count_before) + 3'(count_main);

  // FLUSH drops every count not made by the cycle of its write's access phase: a count due in the
  // flush cycle is held back there, and the registers clear at its end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_pending_q <= '0;
      framing_error_q <= 1'b0;
      config_error_q <= 1'b0;
    end else if (regs_flush) begin
      framing_pending_q <= '0;
      framing_error_q <= 1'b0;
      config_error_q <= 1'b0;
    end else begin
      framing_pending_q <= 2'(framing_total - 3'(framing_total != '0));
      framing_error_q <= framing_total != '0;
      config_error_q <= count_config;
    end
  end

  assign input_regs_framing_error = framing_error_q && !regs_flush;
  assign input_regs_config_error  = config_error_q && !regs_flush;

  // Out of reset. The ready takes this register instead of rst_n, so that the reset input reaches
  // no output port through logic. A beat offered in reset or in the first cycle after it waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // A job is open from its first beat's handshake, before that beat is decided
  assign input_regs_open = state_q != STATE_IDLE || (valid_s0 && beat_s0.user.first) ||
      (valid_s1 && beat_s1.user.first) || (valid_s2 && beat_s2.user.first);

endmodule

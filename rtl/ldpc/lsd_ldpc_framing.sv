// Input job framing and the stream's error rules
//
// One beat at a time is held here. The first beat of a job reads the job table entry, and the
// rate-match unit checks it and gives each codeword's segment lengths and beat count, one codeword
// ahead. Beats of an accepted job go to the input buffer, every other beat is dropped, and a job
// that cannot end with its last codeword ends with a marker. Markers go to the item queue in
// order behind the codewords, because a marker is issued only after the buffer took the beat
// before it.
module lsd_ldpc_framing
  import lsd_ldpc_pkg::*;
#(
    localparam int unsigned BEAT_W = 12,
    localparam int unsigned LANE_W = 6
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

    // Beats to the input buffer
    output logic                          framing_buffer_valid,
    output logic        [  IN_DATA_W-1:0] framing_buffer_data,
    output logic        [     LANE_W-1:0] framing_buffer_lanes,
    output logic                          framing_buffer_first,
    output logic                          framing_buffer_last,
    output logic        [BIT_INDEX_W-1:0] framing_buffer_info_length,
    output logic        [BIT_INDEX_W-1:0] framing_buffer_parity_length,
    output logic                          framing_buffer_repeat,
    output item_meta_t                    framing_buffer_meta,
    output decode_cfg_t                   framing_buffer_cfg,
    input  logic                          buffer_framing_done,
    output logic                          framing_buffer_abort,
    input  logic                          buffer_framing_full,

    // Markers to the item queue
    input  logic       input_framing_marker_room,
    output logic       framing_input_marker_valid,
    output item_meta_t framing_input_marker_meta
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_DATA,
    STATE_DRAIN,
    STATE_REFUSED
  } state_e;

  // Held beat
  logic held_valid_q;
  logic [IN_DATA_W-1:0] held_data_q;
  logic held_last_q;
  in_user_t held_user_q;
  in_user_t user;
  job_entry_t held_entry_q;
  logic accept;
  logic held_clear;

  // Job
  state_e state_q;
  state_e state_d;
  job_entry_t entry_q;
  logic [JOB_W-1:0] job_q;
  code_t code;
  logic first_pending_q;
  logic run_active_q;

  // Codewords
  logic [COUNT_W-1:0] index_q;
  logic last_codeword_q;
  logic codeword_active_q;
  logic [BEAT_W-1:0] beats_left_q;
  logic last_beat_q;
  logic next_last_q;
  logic next_request_q;
  logic [COUNT_W-1:0] next_index_q;
  logic next_valid_q;
  logic params_ready;
  logic codeword_last_beat;
  logic [BIT_INDEX_W-1:0] info_length_q;
  logic [LANE_W-1:0] last_lanes_q;

  // Rate match
  logic rate_request;
  logic [COUNT_W-1:0] rate_index;
  logic rate_valid;
  logic [BIT_INDEX_W-1:0] rate_info_length;
  logic [BIT_INDEX_W-1:0] rate_parity_length;
  logic rate_repeat;
  logic [BEAT_W-1:0] rate_beats;
  logic [LANE_W-1:0] rate_last_lanes;
  logic rate_refused;
  logic rate_single;
  job_entry_t rate_entry;

  // Decisions of the cycle
  logic start_job;
  logic drop;
  logic beat_done;
  logic codeword_start;
  logic codeword_end;
  logic count_framing;
  logic count_config;
  logic set_marker;
  logic marker_framing;
  logic marker_config;
  logic inside_first;
  logic data_state;

  // Marker
  logic marker_pending_q;
  logic marker_framing_q;
  logic marker_config_q;
  logic [JOB_W-1:0] marker_job_q;
  code_t marker_code_q;
  logic marker_issue;

  assign code = '{length: entry_q.length, rate: entry_q.rate};

  // Stream handshake
  assign s_axis_llr_tready = rst_n && !held_valid_q && !buffer_framing_full && !regs_flush;
  assign accept = s_axis_llr_tvalid && s_axis_llr_tready;
  assign held_clear = drop || beat_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_valid_q <= 1'b0;
    else if (regs_flush) held_valid_q <= 1'b0;
    else if (accept) held_valid_q <= 1'b1;
    else if (held_clear) held_valid_q <= 1'b0;
  end

  // The entry is read in the cycle of the first beat's handshake, so software may rewrite it
  // as soon as that beat has been taken
  assign user = in_user_t'(s_axis_llr_tuser);
  assign input_regs_job = user.job;

  always_ff @(posedge clk) begin
    if (accept) begin
      held_data_q <= s_axis_llr_tdata;
      held_last_q <= s_axis_llr_tlast;
      held_user_q <= user;
    end
    if (accept && user.first) held_entry_q <= regs_input_entry;
  end

  // Codeword parameters, the open codeword's or the next one's from the rate-match unit

  assign params_ready = codeword_active_q || next_valid_q || rate_valid;
  assign codeword_last_beat = codeword_active_q ? last_beat_q : rate_single;
  assign inside_first = held_user_q.first && !first_pending_q;

  // The first beat goes on in the cycle in which its entry is found acceptable
  assign data_state = (state_q == STATE_DATA) ||
      (state_q == STATE_SETUP && rate_valid && !rate_refused);

  // Beat decisions. A beat with the first flag starts its job at once, even while the marker of
  // the job it ends still waits for queue room, because no item of the new job can be ready
  // before that marker has gone out.
  always_comb begin
    state_d = state_q;
    start_job = 1'b0;
    drop = 1'b0;
    framing_buffer_valid = 1'b0;
    framing_buffer_abort = 1'b0;
    count_framing = 1'b0;
    count_config = 1'b0;
    set_marker = 1'b0;
    marker_framing = 1'b0;
    marker_config = 1'b0;

    if (state_q == STATE_SETUP && rate_valid) begin
      count_config = rate_refused;
      state_d = rate_refused ? STATE_REFUSED : STATE_DATA;
    end

    if (held_valid_q) begin
      if (state_q == STATE_IDLE) begin
        start_job = held_user_q.first;
        drop = !held_user_q.first;
        count_framing = !held_user_q.first && !run_active_q;
      end else if (!marker_pending_q) begin
        if (data_state) begin
          if (inside_first) begin
            framing_buffer_abort = codeword_active_q;
            count_framing = 1'b1;
            set_marker = 1'b1;
            marker_framing = 1'b1;
            start_job = 1'b1;
          end else if (params_ready && held_last_q && !codeword_last_beat) begin
            drop = 1'b1;
            framing_buffer_abort = codeword_active_q;
            count_framing = 1'b1;
            set_marker = 1'b1;
            marker_framing = 1'b1;
            state_d = STATE_IDLE;
          end else if (params_ready) begin
            framing_buffer_valid = 1'b1;
            if (buffer_framing_done && codeword_last_beat) begin
              if (last_codeword_q) begin
                count_framing = !held_last_q;
                state_d = held_last_q ? STATE_IDLE : STATE_DRAIN;
              end else if (held_last_q) begin
                count_framing = 1'b1;
                set_marker = 1'b1;
                marker_framing = 1'b1;
                state_d = STATE_IDLE;
              end
            end
          end
        end else if (state_q == STATE_DRAIN) begin
          set_marker = held_user_q.first || held_last_q;
          marker_framing = 1'b1;
          start_job = held_user_q.first;
          drop = !held_user_q.first;
          if (held_last_q && !held_user_q.first) state_d = STATE_IDLE;
        end else if (state_q == STATE_REFUSED) begin
          if (inside_first) begin
            count_framing = 1'b1;
            set_marker = 1'b1;
            marker_framing = 1'b1;
            marker_config = 1'b1;
            start_job = 1'b1;
          end else begin
            drop = 1'b1;
            set_marker = held_last_q;
            marker_config = 1'b1;
            if (held_last_q) state_d = STATE_IDLE;
          end
        end
      end
    end

    if (start_job) state_d = STATE_SETUP;
  end

  assign beat_done = framing_buffer_valid && buffer_framing_done;
  assign codeword_start = beat_done && !codeword_active_q;
  assign codeword_end = beat_done && codeword_last_beat;

  // Job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= STATE_IDLE;
    else if (regs_flush) state_q <= STATE_IDLE;
    else state_q <= state_d;
  end

  always_ff @(posedge clk) begin
    if (start_job) begin
      entry_q <= held_entry_q;
      job_q   <= held_user_q.job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else if (regs_flush) begin
      first_pending_q <= 1'b0;
    end else begin
      if (start_job) first_pending_q <= 1'b1;
      else if (held_clear) first_pending_q <= 1'b0;
    end
  end

  // Beats outside a job count once per run, and a run ends with tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_active_q <= 1'b0;
    else if (regs_flush || start_job) run_active_q <= 1'b0;
    else if (drop && state_q == STATE_IDLE) run_active_q <= !held_last_q;
  end

  // Codeword position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      last_codeword_q <= 1'b0;
      codeword_active_q <= 1'b0;
      beats_left_q <= '0;
      last_beat_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_request_q <= 1'b0;
    end else if (regs_flush) begin
      codeword_active_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_request_q <= 1'b0;
    end else begin
      next_request_q <= codeword_start && !last_codeword_q;
      if (start_job) begin
        index_q <= '0;
        last_codeword_q <= held_entry_q.codewords == COUNT_W'(1);
      end else if (codeword_end) begin
        index_q <= index_q + COUNT_W'(1);
        last_codeword_q <= next_last_q;
      end

      if (start_job || framing_buffer_abort || codeword_end) codeword_active_q <= 1'b0;
      else if (codeword_start) codeword_active_q <= 1'b1;

      if (codeword_start) begin
        beats_left_q <= rate_beats - BEAT_W'(1);
        last_beat_q  <= rate_beats == BEAT_W'(2);
      end else if (beat_done) begin
        beats_left_q <= beats_left_q - BEAT_W'(1);
        last_beat_q  <= beats_left_q == BEAT_W'(2);
      end

      if (start_job || codeword_start) next_valid_q <= 1'b0;
      else if (rate_valid) next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (codeword_start) begin
      info_length_q <= rate_info_length;
      last_lanes_q  <= rate_last_lanes;
    end
  end

  // Counts one codeword ahead
  // The next codeword's request waits a cycle, to keep it off the path through the buffer's step
  always_ff @(posedge clk) begin
    next_last_q <= index_q + COUNT_W'(2) == entry_q.codewords;
    if (codeword_start) next_index_q <= index_q + COUNT_W'(1);
  end

  assign rate_request = start_job || next_request_q;
  assign rate_index   = start_job ? '0 : next_index_q;
  assign rate_entry   = start_job ? held_entry_q : entry_q;

  lsd_ldpc_rate_match u_rate_match (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .flush                     (regs_flush),
      .framing_rate_restart      (start_job),
      .framing_rate_request      (rate_request),
      .framing_rate_index        (rate_index),
      .framing_rate_entry        (rate_entry),
      .framing_rate_job          (entry_q),
      .rate_framing_valid        (rate_valid),
      .rate_framing_info_length  (rate_info_length),
      .rate_framing_parity_length(rate_parity_length),
      .rate_framing_repeat       (rate_repeat),
      .rate_framing_beats        (rate_beats),
      .rate_framing_last_lanes   (rate_last_lanes),
      .rate_framing_refused      (rate_refused),
      .rate_framing_single       (rate_single)
  );

  // Beat to the buffer
  assign framing_buffer_data = held_data_q;
  assign framing_buffer_first = !codeword_active_q;
  assign framing_buffer_last = codeword_last_beat;
  assign framing_buffer_lanes = !codeword_last_beat ? LANE_W'(IN_LANES) :
      codeword_active_q ? last_lanes_q : rate_last_lanes;
  assign framing_buffer_info_length = rate_info_length;
  assign framing_buffer_parity_length = rate_parity_length;
  assign framing_buffer_repeat = rate_repeat;

  always_comb begin
    framing_buffer_meta = '0;
    framing_buffer_meta.job = job_q;
    framing_buffer_meta.code = code;
    framing_buffer_meta.info_bits = codeword_active_q ? info_length_q : rate_info_length;
    framing_buffer_meta.end_of_job = last_codeword_q && held_last_q;
  end

  assign framing_buffer_cfg = '{
          code: code,
          limit: entry_q.limit,
          early_stop: entry_q.early_stop
      };

  // Markers
  assign marker_issue = marker_pending_q && input_framing_marker_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_pending_q <= 1'b0;
      marker_framing_q <= 1'b0;
      marker_config_q <= 1'b0;
      framing_input_marker_valid <= 1'b0;
    end else if (regs_flush) begin
      marker_pending_q <= 1'b0;
      framing_input_marker_valid <= 1'b0;
    end else begin
      framing_input_marker_valid <= marker_issue;
      if (set_marker) begin
        marker_pending_q <= 1'b1;
        marker_framing_q <= marker_framing;
        marker_config_q  <= marker_config;
      end else if (marker_issue) begin
        marker_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_marker) begin
      marker_job_q  <= job_q;
      marker_code_q <= code;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_issue) begin
      framing_input_marker_meta <= '0;
      framing_input_marker_meta.job <= marker_job_q;
      framing_input_marker_meta.code <= marker_code_q;
      framing_input_marker_meta.marker <= 1'b1;
      framing_input_marker_meta.end_of_job <= 1'b1;
      framing_input_marker_meta.framing_error <= marker_framing_q;
      framing_input_marker_meta.config_error <= marker_config_q;
    end
  end

  // Counters and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_regs_framing_error <= 1'b0;
      input_regs_config_error  <= 1'b0;
    end else begin
      input_regs_framing_error <= count_framing && !regs_flush;
      input_regs_config_error  <= count_config && !regs_flush;
    end
  end

  assign input_regs_open = state_q != STATE_IDLE;

endmodule

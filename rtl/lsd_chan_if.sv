// Channel stream framing and matrix assembly
//
// Rows collect in an assembly buffer until the matrix has Nr of them, then move to the output
// register that the QR unit reads, so the next matrix assembles while the QR unit is busy. The
// first beat of a job waits for the job's bank to be FREE and copies its configuration entry, and
// after the last beat the end-of-job marker follows the last matrix through the same register. A
// subcarrier change inside a matrix or an early tlast drops the partial matrix.
module lsd_chan_if
  import lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Configuration table
    input lsd_cfg_t [NUM_CFG-1:0] cfg_table,

    // Channel rows
    input  logic                   s_axis_chan_tvalid,
    output logic                   s_axis_chan_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_chan_tdata,
    input  logic [CHAN_USER_W-1:0] s_axis_chan_tuser,
    input  logic                   s_axis_chan_tlast,

    // Bank control
    input  logic     chan_bank_free,
    input  logic     chan_bank,
    output logic     chan_job_start,
    output lsd_cfg_t chan_job_cfg,
    output logic     chan_job_end,

    // QR unit
    output logic       qr_in_valid,
    input  logic       qr_in_ready,
    output lsd_qr_in_t qr_in,

    // Error pulses
    output logic err_short,
    output logic err_index
);

  localparam int unsigned ELEMENT_W = $bits(lsd_iq_t);
  localparam int unsigned ROW_W = MAX_NT * ELEMENT_W;
  localparam int unsigned ROW_COUNT_W = $clog2(MAX_NR);
  localparam int unsigned NV_LSB = 96;

  typedef logic [MAX_NT-1:0][ELEMENT_W-1:0] row_t;

  // Beat fields
  logic [SUB_W-1:0] beat_sub;
  logic [CFG_IDX_W-1:0] beat_cfg_index;
  logic [NV_W-1:0] beat_nv;
  row_t beat_row;

  assign beat_sub = s_axis_chan_tuser[SUB_W-1:0];
  assign beat_cfg_index = s_axis_chan_tuser[SUB_W+:CFG_IDX_W];
  assign beat_nv = s_axis_chan_tdata[NV_LSB+:NV_W];
  assign beat_row = row_t'(s_axis_chan_tdata[ROW_W-1:0]);

  // Framing state
  logic in_job_q;
  lsd_cfg_t job_cfg_q;
  logic job_bank_q;
  logic [ROW_COUNT_W-1:0] row_count_q;
  logic asm_full_q;
  logic marker_owed_q;
  logic err_short_q;
  logic err_index_q;

  // Assembly buffer, valid through row_count_q and asm_full_q
  logic [SUB_W-1:0] asm_sub_q;
  logic [NV_W-1:0] asm_nv_q;
  row_t [MAX_NR-1:0] asm_rows_q;

  // Output register, valid through out_valid_q
  logic out_valid_q;
  lsd_qr_in_t out_q;

  // Input handshake
  logic out_of_reset_q;
  logic marker_in_out;
  logic job_can_start;
  logic beat_accept;

  // tready is held low in the first cycle after the release from this register rather than from
  // rst_n, so the reset input has no path through logic to the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign marker_in_out = out_valid_q && out_q.marker;
  assign job_can_start = chan_bank_free && !marker_owed_q && !marker_in_out;

  // tready comes from state only, never from the beat
  assign s_axis_chan_tready = out_of_reset_q &&
      (flush || (!asm_full_q && (in_job_q || job_can_start)));
  assign beat_accept = s_axis_chan_tvalid && s_axis_chan_tready && !flush;

  // Beat classification
  logic beat_first;
  lsd_cfg_t beat_cfg;
  logic beat_sub_change;
  logic [ROW_COUNT_W-1:0] beat_row_index;
  logic beat_complete;
  logic beat_short;

  assign beat_first = !in_job_q;
  assign beat_cfg = beat_first ? cfg_table[beat_cfg_index] : job_cfg_q;
  assign beat_sub_change = !beat_first && (row_count_q != '0) && (beat_sub != asm_sub_q);
  assign beat_row_index = (beat_first || beat_sub_change) ? '0 : row_count_q;
  assign beat_complete = 3'(beat_row_index) == (beat_cfg.nr - 3'd1);
  assign beat_short = s_axis_chan_tlast && !beat_complete;

  // Job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q <= 1'b0;
    end else if (flush || beat_accept) begin
      in_job_q <= !flush && !s_axis_chan_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cfg_q  <= CFG_RESET;
      job_bank_q <= 1'b0;
    end else if (beat_accept && beat_first) begin
      job_cfg_q  <= beat_cfg;
      job_bank_q <= chan_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_count_q <= '0;
    end else if (flush || beat_accept) begin
      if (flush || beat_complete || s_axis_chan_tlast) begin
        row_count_q <= '0;
      end else begin
        row_count_q <= beat_row_index + 1'b1;
      end
    end
  end

  // Assembly buffer
  always_ff @(posedge clk) begin
    if (beat_accept) begin
      asm_rows_q[beat_row_index] <= beat_row;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && (beat_row_index == '0)) begin
      asm_sub_q <= beat_sub;
      asm_nv_q  <= beat_nv;
    end
  end

  // Hand-over to the QR unit
  logic out_free;
  logic asm_move;
  logic marker_move;
  lsd_qr_in_t matrix_item;
  lsd_qr_in_t marker_item;

  assign out_free = !out_valid_q || qr_in_ready;
  assign asm_move = asm_full_q && out_free;
  assign marker_move = marker_owed_q && !asm_full_q && out_free;

  always_comb begin
    matrix_item            = '0;
    matrix_item.bank       = job_bank_q;
    matrix_item.subcarrier = asm_sub_q;
    matrix_item.modulation = job_cfg_q.modulation;
    matrix_item.nr         = job_cfg_q.nr;
    matrix_item.nt         = job_cfg_q.nt;
    matrix_item.nv         = asm_nv_q;
    for (int unsigned row = 0; row < MAX_NR; row++) begin
      for (int unsigned column = 0; column < MAX_NT; column++) begin
        if ((row < job_cfg_q.nr) && (column < job_cfg_q.nt)) begin
          matrix_item.h[row][column] = asm_rows_q[row][column];
        end
      end
    end
  end

  always_comb begin
    marker_item        = '0;
    marker_item.marker = 1'b1;
    marker_item.bank   = job_bank_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
    end else if (flush || asm_move || (beat_accept && beat_complete)) begin
      asm_full_q <= !flush && beat_accept && beat_complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_owed_q <= 1'b0;
    end else if (flush || marker_move || (beat_accept && s_axis_chan_tlast)) begin
      marker_owed_q <= !flush && beat_accept && s_axis_chan_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush || out_free) begin
      out_valid_q <= !flush && (asm_move || marker_move);
    end
  end

  always_ff @(posedge clk) begin
    if (asm_move || marker_move) begin
      out_q <= asm_move ? matrix_item : marker_item;
    end
  end

  // Hide the item in the first flush cycle, so no marker leaves during a flush
  assign qr_in_valid = out_valid_q && !flush;
  assign qr_in = out_q;
  assign chan_job_end = qr_in_valid && qr_in_ready && out_q.marker;

  // Error pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_short_q <= 1'b0;
      err_index_q <= 1'b0;
    end else begin
      err_short_q <= beat_accept && beat_short;
      err_index_q <= beat_accept && beat_sub_change;
    end
  end

  // The bank takes the job and its copy at the edge that accepts the first beat
  assign chan_job_start = beat_accept && beat_first;
  assign chan_job_cfg = beat_cfg;
  assign err_short = err_short_q;
  assign err_index = err_index_q;

  // Reserved bits of the beat
  logic unused_bits;
  assign unused_bits = ^s_axis_chan_tdata[AXIS_IN_W-1:NV_LSB+NV_W];

endmodule

// Assertions for the LDPC decoder's input unit, bound beside it
module lsd_ldpc_input_checker
  import lsd_ldpc_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned SLOT_W    = 3
) (
    input logic clk,
    // The checks share rst_n with the unit's asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic regs_flush,

    // Ports
    input logic                        s_axis_llr_tvalid,
    input logic                        s_axis_llr_tready,
    input logic                        input_regs_framing_error,
    input logic                        input_regs_config_error,
    input logic                        dispatch_input_free,
    input logic                        input_dispatch_claim,
    input item_meta_t                  input_dispatch_meta,
    input logic        [NUM_CORES-1:0] input_core_load_valid,
    input logic        [ COLUMN_W-1:0] input_core_load_column,
    input llr_row_t                    input_core_load_row,
    input logic        [NUM_CORES-1:0] input_core_start_valid,
    input decode_cfg_t                 input_core_start_cfg,

    // Beat pipeline of the framing
    input logic       valid_s0,
    input logic       valid_s1,
    input logic       valid_s2,
    input logic       short_s2,
    input logic       move,
    input logic       go,
    input logic [1:0] items,
    input logic [1:0] items_found_s2,
    input logic       codeword_end,
    input logic       marker_room,

    // Item queue
    input logic [3:0] queue_count,
    input logic [3:0] occupancy,
    input logic       buffer_push,
    input logic       marker_push,
    input logic       copy_idle,

    // Buffer
    input logic        [         1:0][         1:0] half_state,
    input logic                                     buffer_full,
    input logic                                     fill_active,
    input logic                                     fill_half,
    input logic                                     capture,
    input logic        [COLUMN_W-1:0]               row,
    input logic        [COLUMN_W-1:0]               prefetch_row,
    input logic        [         1:0]               ram_read_enable,
    input logic        [         1:0][COLUMN_W-1:0] ram_read_address,
    input logic        [         1:0]               ram_write_enable,
    input logic        [COLUMN_W-1:0]               ram_write_address,
    input decode_cfg_t                              load_cfg
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned ITEMS_MAX = 3;
  localparam int unsigned ENDS_DEPTH = 4;
  localparam logic [1:0] HALF_FREE = 2'd0;
  localparam logic [1:0] HALF_FILL = 2'd1;
  localparam logic [1:0] HALF_FULL = 2'd2;
  localparam int unsigned READY_LIMIT = 7;

  logic load_any;
  logic start_any;
  logic [7:0] since_accept_q;
  logic out_of_reset_q;
  logic accept;
  logic [1:0] items_go;
  logic [4:0] ahead_s0_q;
  logic [4:0] ahead_s1_q;
  logic [4:0] ahead_s2_q;
  logic [3:0] flushed_q;
  logic [15:0] cycle_q;
  logic [15:0] taken_s0_q;
  logic [15:0] taken_s1_q;
  logic [15:0] taken_s2_q;
  logic [ENDS_DEPTH-1:0][15:0] ends_q;
  logic [15:0] end_age;
  logic [2:0] ends_count_q;

  assign load_any  = |input_core_load_valid;
  assign start_any = |input_core_start_valid;

  // Stream
  assert property (@(posedge clk) !rst_n |-> !s_axis_llr_tready)
  else $error("tready high in reset");

  // Our own count of the cycles after reset, kept apart from the unit's register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  assert property (@(posedge clk) !out_of_reset_q |-> !s_axis_llr_tready)
  else $error("tready high in reset or in the first cycle after it");

  assert property (@(posedge clk) disable iff (!rst_n) regs_flush |-> !s_axis_llr_tready)
  else $error("tready high in the cycle after a FLUSH request");

  assert property (@(posedge clk) disable iff (!rst_n) buffer_full |-> !s_axis_llr_tready)
  else $error("tready high while both buffer halves hold codewords");

  // FLUSH drops every error count not made by the cycle of its write's access phase. A beat
  // taken after the flush cycle counts at the earliest four cycles after its handshake.
  assert property (@(posedge clk) disable iff (!rst_n) !(input_regs_framing_error && regs_flush))
  else $error("framing error counted in a flush cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(input_regs_config_error && regs_flush))
  else $error("configuration error counted in a flush cycle");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flushed_q <= '0;
    else flushed_q <= {flushed_q[2:0], regs_flush};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   flushed_q != '0 |-> !input_regs_framing_error && !input_regs_config_error)
  else $error("error counted in the four cycles after a flush cycle");

  // Room in the item queue. A beat is taken only while the items not yet claimed, those that the
  // beats in flight add when they are decided and the three of the beat fit in the queue, and so
  // a beat is never held for room once taken. Beside each beat in flight we sum the items that
  // waited at its handshake and those that the beats ahead of it have added since, which is
  // checked when it is decided.
  assign accept   = s_axis_llr_tvalid && s_axis_llr_tready;
  assign items_go = go ? items : 2'd0;

  always_ff @(posedge clk) begin
    if (move) begin
      ahead_s0_q <= 5'(occupancy) + 5'(items_go);
      ahead_s1_q <= ahead_s0_q + 5'(items_go);
      ahead_s2_q <= ahead_s1_q + 5'(items_go);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s2 |-> ahead_s2_q + 5'(ITEMS_MAX) <= 5'(QUEUE_DEPTH))
  else $error("beat taken with %0d items waiting or in flight ahead of it", ahead_s2_q);

  // The framing finds the items of a beat of a job of long codewords before it is decided
  assert property (@(posedge clk) disable iff (!rst_n) go && !short_s2 |-> items == items_found_s2)
  else $error("beat decided with %0d items, %0d found before", items, items_found_s2);

  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> marker_room)
  else $error("beat taken and then held for room in the item queue");

  // Every beat taken is decided three cycles after its handshake
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> move)
  else $error("beat not decided three cycles after its handshake");

  // Item queue, which can take up to three items in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'(QUEUE_DEPTH))
  else $error("item queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (buffer_push || marker_push) |=> queue_count != '0 || $past(
      regs_flush
  ))
  else $error("pushed item not in the queue");

  assert property (@(posedge clk) disable iff (!rst_n) input_dispatch_claim |-> dispatch_input_free)
  else $error("claim of a slot that is not free");

  assert property (@(posedge clk) disable iff (!rst_n) input_dispatch_claim |-> !regs_flush)
  else $error("claim in a flush cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   input_dispatch_claim && !input_dispatch_meta.marker |-> copy_idle)
  else $error("codeword claimed while a copy runs");

  assert property (@(posedge clk) disable iff (!rst_n)
                   input_dispatch_claim && input_dispatch_meta.marker |->
                   input_dispatch_meta.end_of_job &&
                   (input_dispatch_meta.framing_error || input_dispatch_meta.config_error))
  else $error("marker without end_of_job or an error flag");

  // Copy: columns 0 to 23 in consecutive cycles, then the start
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(input_core_load_valid))
  else $error("load into two cores at once");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(input_core_start_valid))
  else $error("start of two cores at once");

  assert property (@(posedge clk) disable iff (!rst_n || regs_flush)
                   load_any && input_core_load_column != COLUMN_W'(BLOCK_COLUMNS - 1) |=>
                   input_core_load_valid == $past(
      input_core_load_valid
  ) && input_core_load_column == $past(
      input_core_load_column
  ) + COLUMN_W'(1))
  else $error("copy rows not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n || regs_flush)
                   load_any && input_core_load_column == COLUMN_W'(BLOCK_COLUMNS - 1) |=>
                   input_core_start_valid == $past(
      input_core_load_valid
  ) && input_core_start_cfg == $past(
      load_cfg
  ))
  else $error("no start after the last row");

  assert property (@(posedge clk) disable iff (!rst_n) start_any |-> $past(
      load_any && input_core_load_column == COLUMN_W'(BLOCK_COLUMNS - 1)
  ))
  else $error("start without the last row");

  assert property (@(posedge clk) disable iff (!rst_n) start_any |-> input_core_start_cfg.limit != '0)
  else $error("start with an iteration limit of zero");

  // Loaded rows are zero past Z and never -128
  for (genvar j = 0; j < Z_MAX; j++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) load_any && (j >= code_z(
        load_cfg.code
    )) |-> input_core_load_row[j] == '0)
    else $error("lane %0d past Z not zero", j);

    assert property (@(posedge clk) disable iff (!rst_n)
                     load_any |-> input_core_load_row[j] != llr_t'(-128))
    else $error("lane %0d holds -128", j);
  end

  // Buffer halves
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(half_state[0] == HALF_FILL && half_state[1] == HALF_FILL))
  else $error("both halves filling");

  assert property (@(posedge clk) disable iff (!rst_n)
                   half_state[0] != 2'd3 && half_state[1] != 2'd3)
  else $error("half in an unknown state");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_active |-> half_state[fill_half] == HALF_FILL)
  else $error("filling a half that is not reserved");

  assert property (@(posedge clk) disable iff (!rst_n) capture |-> prefetch_row == row)
  else $error("prefetched row is not the row entered");

  for (genvar h = 0; h < 2; h++) begin : g_half
    assert property (@(posedge clk) disable iff (!rst_n)
                     ram_read_enable[h] && ram_write_enable[h] |->
                     ram_read_address[h] != ram_write_address)
    else $error("row %0d of half %0d read while written", ram_write_address, h);

    assert property (@(posedge clk) disable iff (!rst_n)
                     ram_write_enable[h] |-> half_state[h] != HALF_FREE || $past(
        half_state[h] != HALF_FREE
    ))
    else $error("write into a free half");
  end

  // A complete codeword reaches the queue within C_in of its last beat's handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_accept_q <= '0;
    else if (s_axis_llr_tvalid && s_axis_llr_tready) since_accept_q <= 8'd1;
    else if (since_accept_q != '1) since_accept_q <= since_accept_q + 8'd1;
  end

  assert property (@(posedge clk) disable iff (!rst_n || regs_flush)
                   buffer_push |-> since_accept_q <= 8'(READY_LIMIT))
  else $error("codeword ready %0d cycles after its last beat", since_accept_q);

  // The same bound from the handshake of the codeword's own last beat, which the beats taken after
  // it do not hide. The handshake cycles ride beside the beat pipeline, modulo 2^16, and those of
  // the beats that end a codeword wait in order for their push.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 16'd1;
  end

  always_ff @(posedge clk) begin
    if (accept) taken_s0_q <= cycle_q;
    if (move) begin
      taken_s1_q <= taken_s0_q;
      taken_s2_q <= taken_s1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_count_q <= '0;
    end else if (regs_flush) begin
      ends_count_q <= '0;
    end else begin
      if (buffer_push) begin
        for (int unsigned i = 0; i + 1 < ENDS_DEPTH; i++) ends_q[i] <= ends_q[i+1];
      end
      if (codeword_end) ends_q[3'(ends_count_q)-3'(buffer_push)] <= taken_s2_q;
      ends_count_q <= ends_count_q + 3'(codeword_end) - 3'(buffer_push);
    end
  end

  assign end_age = cycle_q - ends_q[0];

  assert property (@(posedge clk) disable iff (!rst_n || regs_flush)
                   buffer_push |-> ends_count_q != '0 && end_age <= 16'(READY_LIMIT))
  else $error("codeword ready %0d cycles after the handshake of its last beat", end_age);

  assert property (@(posedge clk) disable iff (!rst_n) ends_count_q <= 3'(ENDS_DEPTH))
  else $error("more codewords decided than the check keeps");

endmodule

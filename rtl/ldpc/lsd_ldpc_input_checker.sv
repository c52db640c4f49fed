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
    input logic                        dispatch_input_free,
    input logic                        input_dispatch_claim,
    input item_meta_t                  input_dispatch_meta,
    input logic        [NUM_CORES-1:0] input_core_load_valid,
    input logic        [ COLUMN_W-1:0] input_core_load_column,
    input llr_row_t                    input_core_load_row,
    input logic        [NUM_CORES-1:0] input_core_start_valid,
    input decode_cfg_t                 input_core_start_cfg,

    // Item queue
    input logic [3:0] queue_count,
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
  localparam logic [1:0] HALF_FREE = 2'd0;
  localparam logic [1:0] HALF_FILL = 2'd1;
  localparam logic [1:0] HALF_FULL = 2'd2;
  localparam int unsigned READY_LIMIT = 7;

  logic load_any;
  logic start_any;
  logic [7:0] since_accept_q;
  logic out_of_reset_q;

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

  assert property (@(posedge clk) disable iff (!rst_n) !(input_regs_framing_error && regs_flush))
  else $error("framing error counted in a flush cycle");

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

endmodule

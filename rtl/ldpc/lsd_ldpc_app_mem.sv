// APP memories and hard decisions of both slots of a core
//
// Each slot has its own APP memory, so a load into an idle slot never takes a port that the other
// slot's decoding needs. The write port of a slot is shared by loads and by the update path, and
// the hard decisions are flops written with it. An update write also compares the new signs with
// the hard decisions it replaces, and the registered result gives the change flag one cycle later.
module lsd_ldpc_app_mem
  import lsd_ldpc_pkg::*;
(
    input logic clk,

    // Load of one row into an idle slot
    input logic                    load_valid,
    input logic                    load_slot,
    input logic     [COLUMN_W-1:0] load_column,
    input llr_row_t                load_row,

    // Read path, data in the next cycle
    input  logic                    read_valid,
    input  logic                    read_slot,
    input  logic     [COLUMN_W-1:0] read_column,
    output app_row_t                read_row,

    // Update path, stage 5
    input logic                    update_valid,
    input logic                    update_slot,
    input logic     [COLUMN_W-1:0] update_column,
    input app_row_t                update_row,
    input bit_row_t                update_lanes,

    // Stage 6
    output logic update_changed,

    // Hard decision read of five rows from bits_column upward, data in the next cycle
    input  logic                     bits_slot,
    input  logic      [COLUMN_W-1:0] bits_column,
    output bit_rows_t                bits_row
);

  app_row_t load_app_row;
  bit_row_t load_bits;
  bit_row_t update_bits;
  app_row_t [SLOTS_PER_CORE-1:0] slot_read_row;
  logic read_slot_q;

  bit_row_t [SLOTS_PER_CORE-1:0][BLOCK_COLUMNS-1:0] hard_q;
  bit_row_t update_old_bits;
  bit_rows_t bits_next;
  bit_row_t change;
  bit_row_t change_q;
  bit_rows_t bits_q;

  // Load row, sign-extended
  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      load_app_row[r] = APP_W'(load_row[r]);
      load_bits[r] = load_row[r][LLR_W-1];
      update_bits[r] = update_row[r][APP_W-1];
    end
  end

  // APP memory of each slot
  for (genvar s = 0; s < SLOTS_PER_CORE; s++) begin : g_slot
    logic slot_load;
    logic slot_update;
    logic slot_write;
    logic [COLUMN_W-1:0] slot_write_column;
    app_row_t slot_write_row;

    assign slot_load = load_valid && (load_slot == 1'(s));
    assign slot_update = update_valid && (update_slot == 1'(s));
    assign slot_write = slot_load || slot_update;
    assign slot_write_column = slot_load ? load_column : update_column;
    assign slot_write_row = slot_load ? load_app_row : update_row;

    lsd_ldpc_ram #(
        .DEPTH    (BLOCK_COLUMNS),
        .WIDTH    ($bits(app_row_t)),
        .READ_HOLD(1'b0)
    ) u_app_ram (
        .clk          (clk),
        .read_enable  (read_valid && (read_slot == 1'(s))),
        .read_address (read_column),
        .read_data    (slot_read_row[s]),
        .write_enable (slot_write),
        .write_address(slot_write_column),
        .write_data   (slot_write_row)
    );

    // Hard decisions
    for (genvar c = 0; c < BLOCK_COLUMNS; c++) begin : g_column
      always_ff @(posedge clk) begin
        if (slot_load && (load_column == COLUMN_W'(c))) begin
          hard_q[s][c] <= load_bits;
        end else if (slot_update && (update_column == COLUMN_W'(c))) begin
          hard_q[s][c] <= update_bits;
        end
      end
    end
  end

  // Read data of the slot read last
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_slot_q <= read_slot;
    end
  end

  assign read_row = slot_read_row[read_slot_q];

  // Hard decision rows read, with one compare per stored row so that columns 24 to 31 read zero,
  // and so do the rows of a read past column 23
  always_comb begin
    update_old_bits = '0;
    bits_next = '0;
    for (int unsigned s = 0; s < SLOTS_PER_CORE; s++) begin
      for (int unsigned c = 0; c < BLOCK_COLUMNS; c++) begin
        if (update_slot == 1'(s) && update_column == COLUMN_W'(c)) begin
          update_old_bits = hard_q[s][c];
        end
        for (int unsigned r = 0; r < BITS_READ_ROWS; r++) begin
          if (c + r < BLOCK_COLUMNS && bits_slot == 1'(s) && bits_column == COLUMN_W'(c)) begin
            bits_next[r] = hard_q[s][c+r];
          end
        end
      end
    end
  end

  // Hard decision change, lanes below Z only
  assign change = (update_bits ^ update_old_bits) & update_lanes;

  always_ff @(posedge clk) begin
    if (update_valid) begin
      change_q <= change;
    end else begin
      change_q <= '0;
    end
  end

  assign update_changed = |change_q;

  // Hard decision read
  always_ff @(posedge clk) begin
    bits_q <= bits_next;
  end

  assign bits_row = bits_q;

endmodule

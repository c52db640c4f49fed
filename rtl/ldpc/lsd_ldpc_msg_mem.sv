// Message memory of both slots of a core
//
// The record of a layer holds, for each row, the scaled minima, the index and the sign product,
// and the sign memory holds the sign of Q of every circulant and row. A read addresses both in
// stage 1 and gets back R_old in stage 2, zero in the first iteration of a codeword. Records are
// addressed by slot and layer, signs by slot and circulant.
module lsd_ldpc_msg_mem
  import lsd_ldpc_pkg::*;
(
    input logic clk,

    // Read, stage 1
    input  logic                                 read_valid,
    input  logic                                 read_slot,
    input  logic     [   LAYER_W-1:0]            read_layer,
    input  logic     [    EDGE_W-1:0]            read_edge,
    // Old message, stage 2
    input  logic     [POSITION_W-1:0]            old_position,
    input  logic                                 old_first_iteration,
    output bit_row_t                             old_negative,
    output logic     [     Z_MAX-1:0][MSG_W-1:0] old_magnitude,

    // Record of a layer
    input logic                                   record_valid,
    input logic                                   record_slot,
    input logic     [LAYER_W-1:0]                 record_layer,
    input logic     [  Z_MAX-1:0][     MSG_W-1:0] record_scaled_min1,
    input logic     [  Z_MAX-1:0][     MSG_W-1:0] record_scaled_min2,
    input logic     [  Z_MAX-1:0][POSITION_W-1:0] record_index,
    input bit_row_t                               record_sign,

    // Signs of one circulant
    input logic                  sign_valid,
    input logic                  sign_slot,
    input logic     [EDGE_W-1:0] sign_edge,
    input bit_row_t              sign_bits
);

  typedef struct packed {
    logic                  sign;
    logic [POSITION_W-1:0] index;
    logic [MSG_W-1:0]      scaled_min2;
    logic [MSG_W-1:0]      scaled_min1;
  } record_t;

  typedef record_t [Z_MAX-1:0] record_row_t;

  localparam int unsigned RECORD_DEPTH = SLOTS_PER_CORE << LAYER_W;
  localparam int unsigned RECORD_ADDR_W = 1 + LAYER_W;
  localparam int unsigned SIGN_SLOT_BASE = 96;
  localparam int unsigned SIGN_DEPTH = SIGN_SLOT_BASE + MAX_EDGES;
  localparam int unsigned SIGN_ADDR_W = $clog2(SIGN_DEPTH);

  logic [RECORD_ADDR_W-1:0] record_read_address;
  logic [RECORD_ADDR_W-1:0] record_write_address;
  record_row_t record_write_row;
  record_row_t record_read_row;

  logic [SIGN_ADDR_W-1:0] sign_read_address;
  logic [SIGN_ADDR_W-1:0] sign_write_address;
  bit_row_t sign_read_bits;

  // Slot 1 starts at word 96 of the sign memory, a multiple of the macro depth of 32, so that the
  // offset adds to the upper address bits alone
  function automatic logic [SIGN_ADDR_W-1:0] sign_address(logic slot,
                                                          logic [EDGE_W-1:0] edge_index);
    return slot ? SIGN_ADDR_W'(edge_index) + SIGN_ADDR_W'(SIGN_SLOT_BASE) :
        SIGN_ADDR_W'(edge_index);
  endfunction

  // Records
  assign record_read_address  = {read_slot, read_layer};
  assign record_write_address = {record_slot, record_layer};

  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      record_write_row[r].sign = record_sign[r];
      record_write_row[r].index = record_index[r];
      record_write_row[r].scaled_min2 = record_scaled_min2[r];
      record_write_row[r].scaled_min1 = record_scaled_min1[r];
    end
  end

  lsd_ldpc_ram #(
      .DEPTH    (RECORD_DEPTH),
      .WIDTH    ($bits(record_row_t)),
      .READ_HOLD(1'b0)
  ) u_record_ram (
      .clk          (clk),
      .read_enable  (read_valid),
      .read_address (record_read_address),
      .read_data    (record_read_row),
      .write_enable (record_valid),
      .write_address(record_write_address),
      .write_data   (record_write_row)
  );

  // Signs
  assign sign_read_address  = sign_address(read_slot, read_edge);
  assign sign_write_address = sign_address(sign_slot, sign_edge);

  lsd_ldpc_ram #(
      .DEPTH    (SIGN_DEPTH),
      .WIDTH    (Z_MAX),
      .READ_HOLD(1'b0)
  ) u_sign_ram (
      .clk          (clk),
      .read_enable  (read_valid),
      .read_address (sign_read_address),
      .read_data    (sign_read_bits),
      .write_enable (sign_valid),
      .write_address(sign_write_address),
      .write_data   (sign_bits)
  );

  // R_old
  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      if (old_first_iteration) begin
        old_negative[r]  = 1'b0;
        old_magnitude[r] = '0;
      end else begin
        old_negative[r] = record_read_row[r].sign ^ sign_read_bits[r];
        old_magnitude[r] = (old_position == record_read_row[r].index) ?
            record_read_row[r].scaled_min2 : record_read_row[r].scaled_min1;
      end
    end
  end

endmodule

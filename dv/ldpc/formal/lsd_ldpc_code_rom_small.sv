// Small code table for the sequencer proofs, compiled in place of the code ROM. The rate bits of
// the code index pick one of three short codes on columns 0 to 4, whose layers have weight 2 to 4
// and share columns, so every stall and wait of the sequencer is reached within a few dozen
// cycles.
module lsd_ldpc_code_rom
  import lsd_ldpc_pkg::code_t;
  import lsd_ldpc_pkg::EDGE_W;
  import lsd_ldpc_pkg::COLUMN_W;
  import lsd_ldpc_pkg::SHIFT_W;
  import lsd_ldpc_pkg::LAYER_W;
  import lsd_ldpc_pkg::POSITION_W;
(
    input  logic [$bits(code_t)-1:0] code_index,
    input  logic [       EDGE_W-1:0] edge_index,
    output logic [     COLUMN_W-1:0] column,
    output logic [      SHIFT_W-1:0] shift,
    output logic [      LAYER_W-1:0] layer,
    output logic [   POSITION_W-1:0] position,
    output logic                     layer_last,
    output logic                     code_last
);

  typedef struct packed {
    logic [COLUMN_W-1:0]   column;
    logic [SHIFT_W-1:0]    shift;
    logic [LAYER_W-1:0]    layer;
    logic [POSITION_W-1:0] position;
    logic                  layer_last;
    logic                  code_last;
  } entry_t;

  entry_t entry;

  // Every shift is nonzero, so no real entry reads as zero, as in the code ROM
  always_comb begin
    entry = '0;
    unique case (code_index[1:0])
      // Code A: three layers of weight 2, the last on columns of the other two
      2'd0: begin
        case (edge_index)
          EDGE_W'(0): entry = {COLUMN_W'(0), SHIFT_W'(1), LAYER_W'(0), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(1): entry = {COLUMN_W'(1), SHIFT_W'(2), LAYER_W'(0), POSITION_W'(1), 1'b1, 1'b0};
          EDGE_W'(2): entry = {COLUMN_W'(2), SHIFT_W'(3), LAYER_W'(1), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(3): entry = {COLUMN_W'(3), SHIFT_W'(4), LAYER_W'(1), POSITION_W'(1), 1'b1, 1'b0};
          EDGE_W'(4): entry = {COLUMN_W'(1), SHIFT_W'(5), LAYER_W'(2), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(5): entry = {COLUMN_W'(2), SHIFT_W'(6), LAYER_W'(2), POSITION_W'(1), 1'b1, 1'b1};
          default: ;
        endcase
      end

      // Code B: a layer of weight 4 and one of weight 3 on two of its columns
      2'd1: begin
        case (edge_index)
          EDGE_W'(0): entry = {COLUMN_W'(1), SHIFT_W'(7), LAYER_W'(0), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(1): entry = {COLUMN_W'(3), SHIFT_W'(8), LAYER_W'(0), POSITION_W'(1), 1'b0, 1'b0};
          EDGE_W'(2): entry = {COLUMN_W'(0), SHIFT_W'(9), LAYER_W'(0), POSITION_W'(2), 1'b0, 1'b0};
          EDGE_W'(3): entry = {COLUMN_W'(2), SHIFT_W'(10), LAYER_W'(0), POSITION_W'(3), 1'b1, 1'b0};
          EDGE_W'(4): entry = {COLUMN_W'(4), SHIFT_W'(11), LAYER_W'(1), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(5): entry = {COLUMN_W'(3), SHIFT_W'(12), LAYER_W'(1), POSITION_W'(1), 1'b0, 1'b0};
          EDGE_W'(6): entry = {COLUMN_W'(1), SHIFT_W'(13), LAYER_W'(1), POSITION_W'(2), 1'b1, 1'b1};
          default: ;
        endcase
      end

      // Code C: one layer of weight 2, so an iteration and its result come early
      default: begin
        case (edge_index)
          EDGE_W'(0): entry = {COLUMN_W'(4), SHIFT_W'(14), LAYER_W'(0), POSITION_W'(0), 1'b0, 1'b0};
          EDGE_W'(1): entry = {COLUMN_W'(0), SHIFT_W'(15), LAYER_W'(0), POSITION_W'(1), 1'b1, 1'b1};
          default: ;
        endcase
      end
    endcase
  end

  assign {column, shift, layer, position, layer_last, code_last} = entry;

endmodule

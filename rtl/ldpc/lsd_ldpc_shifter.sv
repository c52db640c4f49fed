// Cyclic shift of one row within Z lanes
//
// Lane r of the output takes lane (r + shift) mod Z of the input, and lanes Z to 80 are zero. We
// repeat the Z lanes of the input once above themselves and shift that doubled row right by a
// seven-level log shifter, so the wrap costs one mux on Z per lane. The shift must be below Z.
module lsd_ldpc_shifter
  import lsd_ldpc_pkg::*;
#(
    parameter int unsigned WIDTH = APP_W
) (
    input  length_e                          length,
    input  logic    [SHIFT_W-1:0]            shift,
    input  logic    [  Z_MAX-1:0][WIDTH-1:0] data_in,
    output logic    [  Z_MAX-1:0][WIDTH-1:0] data_out
);

  localparam int unsigned DOUBLE = 2 * Z_MAX;

  typedef logic [DOUBLE-1:0][WIDTH-1:0] double_row_t;

  double_row_t doubled;
  double_row_t level[SHIFT_W+1];
  bit_row_t lanes;

  // Doubled row
  always_comb begin
    for (int unsigned i = 0; i < DOUBLE; i++) begin
      unique case (length)
        LENGTH_648:  doubled[i] = (i < 2 * 27) ? data_in[i%27] : '0;
        LENGTH_1296: doubled[i] = (i < 2 * 54) ? data_in[i%54] : '0;
        default:     doubled[i] = data_in[i%Z_MAX];
      endcase
    end
  end

  // Log shifter
  assign level[0] = doubled;

  for (genvar k = 0; k < SHIFT_W; k++) begin : g_level
    assign level[k+1] = shift[k] ? (level[k] >> (WIDTH * (1 << k))) : level[k];
  end

  // Lanes Z to 80
  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      unique case (length)
        LENGTH_648:  lanes[r] = r < 27;
        LENGTH_1296: lanes[r] = r < 54;
        default:     lanes[r] = 1'b1;
      endcase
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      data_out[r] = lanes[r] ? level[SHIFT_W][r] : '0;
    end
  end

endmodule

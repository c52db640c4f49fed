// Shifter against its m05 copy, for every shift below Z as the code tables give it
module lsd_ldpc_m05_miter
  import lsd_ldpc_pkg::*;
(
    input length_e                       length,
    input logic    [SHIFT_W-1:0]         shift,
    input logic    [Z_MAX-1:0][APP_W-1:0] data_in
);

  logic [Z_MAX-1:0][APP_W-1:0] original_out;
  logic [Z_MAX-1:0][APP_W-1:0] mutant_out;
  int unsigned z;

  lsd_ldpc_shifter #(
      .WIDTH(APP_W)
  ) u_original (
      .length  (length),
      .shift   (shift),
      .data_in (data_in),
      .data_out(original_out)
  );

  lsd_ldpc_shifter_mutant #(
      .WIDTH(APP_W)
  ) u_mutant (
      .length  (length),
      .shift   (shift),
      .data_in (data_in),
      .data_out(mutant_out)
  );

  always_comb begin
    unique case (length)
      LENGTH_648:  z = 27;
      LENGTH_1296: z = 54;
      default:     z = 81;
    endcase
`ifndef LSD_LDPC_MITER_FREE
    assume (int'(shift) < z);
`endif
    assert (mutant_out == original_out);
  end

endmodule

// New message and APP of one circulant
//
// In stage 2 we take Q from the FIFO and the state set of the layer and form R_new, which has the
// sign of the product without this circulant and the scaled min2 at the minimum's own position.
// In stage 3 we add it to Q with saturation, and the row leaves in a register.
module lsd_ldpc_update
  import lsd_ldpc_pkg::*;
(
    input logic clk,

    // Stage 2
    input logic                                      message_enable,
    input logic     [POSITION_W-1:0]                 message_position,
    input logic     [     Z_MAX-1:0][     MSG_W-1:0] message_scaled_min1,
    input logic     [     Z_MAX-1:0][     MSG_W-1:0] message_scaled_min2,
    input logic     [     Z_MAX-1:0][POSITION_W-1:0] message_index,
    input bit_row_t                                  message_sign,
    input app_row_t                                  message_fifo_q,

    // Stage 3
    input  logic     app_enable,
    output app_row_t app_row
);

  localparam int unsigned SUM_W = APP_W + 1;

  typedef logic signed [MSG_W:0] message_t;

  message_t [Z_MAX-1:0] r_new_q;
  app_row_t q_q;
  app_row_t app_q;
  app_row_t app_next;

  // R_new
  always_ff @(posedge clk) begin
    if (message_enable) begin
      for (int unsigned r = 0; r < Z_MAX; r++) begin
        logic [MSG_W-1:0] magnitude;

        magnitude = (message_position == message_index[r]) ? message_scaled_min2[r] :
            message_scaled_min1[r];
        r_new_q[r] <= (message_sign[r] ^ message_fifo_q[r][APP_W-1]) ? -message_t'(magnitude) :
            message_t'(magnitude);
      end
      q_q <= message_fifo_q;
    end
  end

  // APP = sat(Q + R_new)
  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      logic signed [SUM_W-1:0] sum;

      sum = SUM_W'(q_q[r]) + SUM_W'(r_new_q[r]);
      if (sum > SUM_W'(APP_MAX)) begin
        app_next[r] = app_t'(APP_MAX);
      end else if (sum < -SUM_W'(APP_MAX)) begin
        app_next[r] = -app_t'(APP_MAX);
      end else begin
        app_next[r] = app_t'(sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (app_enable) begin
      app_q <= app_next;
    end
  end

  assign app_row = app_q;

endmodule

// Assertions of the back end, with the LLR unit's stream stage connected by the binding below
module lsd_backend_checker
  import lsd_pkg::*;
(
    input logic                                                    clk,
    // Assertions sample rst_n for disable iff, no flop resets synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                    advance,
    input logic                                                    flush,
    input logic                                                    be_valid,
    input logic [                 2:0]                             be_nt,
    input logic [      LLR_USER_W-1:0]                             be_user,
    input logic                                                    be_last,
    input logic                                                    beat_valid,
    input logic [      AXIS_OUT_W-1:0]                             beat_llr,
    input logic [      LLR_USER_W-1:0]                             beat_user,
    input logic                                                    beat_last,
    input logic                                                    llr_stream_valid_s4,
    input logic [           MAX_K-1:0]                             llr_member_s4,
    input logic [           MAX_K-1:0][METRIC_W-1:0]               llr_metric_s4,
    input logic [LANES_PER_STREAM-1:0][   MAX_K-1:0]               llr_bit_s4,
    input logic [LANES_PER_STREAM-1:0][         1:0][METRIC_W-1:0] llr_side_min_s4,
    input logic [LANES_PER_STREAM-1:0][         1:0]               llr_side_found_s4
);

  localparam int unsigned OFFSET = 8;
  localparam int unsigned DUE_W = MAX_NT + OFFSET;
  localparam int unsigned SPACING_W = 4;

  logic accept;
  assign accept = advance && be_valid && !flush;

  logic [AXIS_OUT_W+LLR_USER_W+1:0] outputs;
  assign outputs = {beat_valid, beat_llr, beat_user, beat_last};

  // Beats due, bit i is the advance cycle i from now. A list at the inputs in cycle x is due in
  // cycle x + Nt + 8.
  logic [DUE_W-1:0] due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= '0;
    end else if (flush) begin
      due <= '0;
    end else if (advance) begin
      due <= (due >> 1) | (accept ? DUE_W'(1) << (32'(be_nt) + OFFSET - 1) : '0);
    end
  end

  // Side data of the beats due, in the same places
  logic [DUE_W-1:0][LLR_USER_W:0] due_side;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned i = 0; i < DUE_W; i++) begin
        if (accept && i == 32'(be_nt) + OFFSET - 1) begin
          due_side[i] <= {be_user, be_last};
        end else if (i + 1 < DUE_W) begin
          due_side[i] <= due_side[i+1];
        end
      end
    end
  end

  // Spacing since the previous input
  logic seen;
  logic [SPACING_W-1:0] spacing;
  logic [2:0] previous_nt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      spacing <= '0;
      previous_nt <= '0;
    end else if (flush) begin
      seen <= 1'b0;
      spacing <= '0;
    end else if (advance) begin
      if (accept) begin
        seen <= 1'b1;
        spacing <= SPACING_W'(1);
        previous_nt <= be_nt;
      end else if (spacing != '1) begin
        spacing <= spacing + SPACING_W'(1);
      end
    end
  end

  // Minimum on each side, one of its members and no larger than any
  logic min_ok;

  always_comb begin
    min_ok = 1'b1;
    for (int unsigned q = 0; q < LANES_PER_STREAM; q++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        logic any;
        logic hit;
        any = 1'b0;
        hit = 1'b0;
        for (int unsigned i = 0; i < MAX_K; i++) begin
          if (llr_member_s4[i] && llr_bit_s4[q][i] == 1'(b)) begin
            any = 1'b1;
            hit = hit || llr_side_min_s4[q][b] == llr_metric_s4[i];
            if ($signed(llr_side_min_s4[q][b]) > $signed(llr_metric_s4[i])) begin
              min_ok = 1'b0;
            end
          end
        end
        if (any != llr_side_found_s4[q][b] || any != hit) begin
          min_ok = 1'b0;
        end
      end
    end
  end

  // Beat exactly Nt + 8 advance cycles after the input
  beat_on_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid == due[0]);

  beat_side_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      due[0] |-> beat_valid && ({beat_user, beat_last} == due_side[0]));

  legal_streams_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> be_nt >= 3'd1 && be_nt <= 3'(MAX_NT));

  input_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && seen |-> 32'(spacing) >= 32'(previous_nt));

  frozen_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && !flush |=> $stable(outputs));

  minimum_search_a :
  assert property (@(posedge clk) disable iff (!rst_n) llr_stream_valid_s4 |-> min_ok);

endmodule

`ifndef SYNTHESIS
bind lsd_backend lsd_backend_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .advance            (advance[BACKEND_LEAF_LLR]),
    .flush              (flush),
    .be_valid           (be_valid),
    .be_nt              (be_side.nt),
    .be_user            ({be_side.error, be_side.subcarrier}),
    .be_last            (be_side.last),
    .beat_valid         (beat_valid),
    .beat_llr           (beat_llr),
    .beat_user          (beat_user),
    .beat_last          (beat_last),
    .llr_stream_valid_s4(u_llr.stream_valid_s4),
    .llr_member_s4      (u_llr.member_s4),
    .llr_metric_s4      (u_llr.metric_s4),
    .llr_bit_s4         (u_llr.bit_s4),
    .llr_side_min_s4    (u_llr.side_min_s4),
    .llr_side_found_s4  (u_llr.side_found_s4)
);
`endif

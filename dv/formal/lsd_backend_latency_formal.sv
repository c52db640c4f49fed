// Back-end latency: a list at the inputs in advance cycle x gives its beat in cycle x + Nt + 8
module lsd_backend_latency_formal
  import lsd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           advance,
    input logic           flush,
    input logic           be_valid,
    input lsd_cand_list_t be_list,
    input lsd_side_t      be_side,
    input logic           pick
);

  localparam int unsigned OFFSET = 8;
  localparam int unsigned DUE_W = MAX_NT + OFFSET;
  localparam int unsigned WAIT_W = 4;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic beat_valid;
  logic [AXIS_OUT_W-1:0] beat_llr;
  logic [LLR_USER_W-1:0] beat_user;
  logic beat_last;

  lsd_backend dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   ({BACKEND_LEAVES{advance}}),
      .flush     (flush),
      .be_valid  (be_valid),
      .be_list   (be_list),
      .be_side   (be_side),
      .beat_valid(beat_valid),
      .beat_llr  (beat_llr),
      .beat_user (beat_user),
      .beat_last (beat_last)
  );

  logic accept;
  assign accept = advance && be_valid && !flush;

  // Input rules: legal stream count, and the next list no earlier than Nt cycles after the last
  logic seen_q;
  logic [2:0] previous_nt_q;
  logic [2:0] spacing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      previous_nt_q <= '0;
      spacing_q <= '0;
    end else if (flush) begin
      seen_q <= 1'b0;
    end else if (advance) begin
      if (accept) begin
        seen_q <= 1'b1;
        previous_nt_q <= be_side.nt;
        spacing_q <= 3'd1;
      end else if (spacing_q != '1) begin
        spacing_q <= spacing_q + 3'd1;
      end
    end
  end

  always_comb begin
    if (accept) begin
      assume (be_side.nt >= 3'd1 && be_side.nt <= 3'(MAX_NT));
      assume (!seen_q || spacing_q >= previous_nt_q);
    end
  end

  // Beats due, bit i is the advance cycle i from now
  logic [DUE_W-1:0] due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (flush) begin
      due_q <= '0;
    end else if (advance) begin
      due_q <= (due_q >> 1) | (accept ? DUE_W'(1) << (32'(be_side.nt) + OFFSET - 1) : '0);
    end
  end

  // One tracked list and its side data
  logic tracked_q;
  logic [WAIT_W-1:0] wait_q;
  logic [SUB_W-1:0] subcarrier_q;
  logic error_q;
  logic last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      wait_q <= '0;
      subcarrier_q <= '0;
      error_q <= 1'b0;
      last_q <= 1'b0;
    end else if (flush) begin
      tracked_q <= 1'b0;
    end else if (advance) begin
      if (!tracked_q && accept && pick) begin
        tracked_q <= 1'b1;
        wait_q <= WAIT_W'(32'(be_side.nt) + OFFSET - 1);
        subcarrier_q <= be_side.subcarrier;
        error_q <= be_side.error;
        last_q <= be_side.last;
      end else if (tracked_q) begin
        if (wait_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          wait_q <= wait_q - 1'b1;
        end
      end
    end
  end

  // A beat exactly when one is due
  beat_on_time_a :
  assert property (@(posedge clk) !rst_n || (beat_valid == due_q[0]));

  tracked_due_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || due_q[wait_q]);

  // The tracked list's beat carries its side data
  beat_side_a :
  assert property (@(posedge clk) !rst_n || !tracked_q || (wait_q != '0) ||
                   (beat_valid && (beat_user == {error_q, subcarrier_q}) && (beat_last == last_q)));

endmodule

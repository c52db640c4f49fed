// Back end of the vector path, the trace-back and the LLR unit. The dispatcher's collection
// register drives the inputs and counts as the first register of this pipeline, so a list shown
// at the inputs in cycle x gives its beat in cycle x + Nt + 8. The next list may follow Nt cycles
// later.
module lsd_backend
  import lsd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [BACKEND_LEAVES-1:0] advance,
    input  logic                                flush,
    input  logic                                be_valid,
    input  lsd_cand_list_t                      be_list,
    input  lsd_side_t                           be_side,
    output logic                                beat_valid,
    output logic           [    AXIS_OUT_W-1:0] beat_llr,
    output logic           [    LLR_USER_W-1:0] beat_user,
    output logic                                beat_last
);

  // Trace-back
  logic trace_llr_valid_s3;
  lsd_side_t trace_llr_side_s3;
  logic [MAX_K-1:0] trace_llr_member_s3;
  logic [MAX_K-1:0][METRIC_W-1:0] trace_llr_metric_s3;
  logic [MAX_NT-1:0][LANES_PER_STREAM-1:0][MAX_K-1:0] trace_llr_bit_s3;

  lsd_traceback u_traceback (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (advance[BACKEND_LEAF_TRACEBACK]),
      .flush              (flush),
      .be_trace_valid_s0  (be_valid),
      .be_trace_list_s0   (be_list),
      .be_trace_side_s0   (be_side),
      .trace_llr_valid_s3 (trace_llr_valid_s3),
      .trace_llr_side_s3  (trace_llr_side_s3),
      .trace_llr_member_s3(trace_llr_member_s3),
      .trace_llr_metric_s3(trace_llr_metric_s3),
      .trace_llr_bit_s3   (trace_llr_bit_s3)
  );

  // LLR unit
  lsd_llr u_llr (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (advance[BACKEND_LEAF_LLR]),
      .flush              (flush),
      .trace_llr_valid_s3 (trace_llr_valid_s3),
      .trace_llr_side_s3  (trace_llr_side_s3),
      .trace_llr_member_s3(trace_llr_member_s3),
      .trace_llr_metric_s3(trace_llr_metric_s3),
      .trace_llr_bit_s3   (trace_llr_bit_s3),
      .beat_valid         (beat_valid),
      .beat_llr           (beat_llr),
      .beat_user          (beat_user),
      .beat_last          (beat_last)
  );

endmodule

// Testbench of the rsqrt unit, one request per cycle against the model
module tb_rsqrt;

  import lsd_pkg::*;
  import lsd_qr_pkg::*;

  localparam int unsigned TAG_W = 3;

  logic                     clk;
  logic                     rst_n;
  logic                     req_valid;
  logic [        TAG_W-1:0] req_tag;
  logic [       NORM_W-1:0] req_norm;
  logic                     rsp_valid;
  logic [        TAG_W-1:0] rsp_tag;
  logic [      RSQRT_W-1:0] rsp_w;
  logic [RSQRT_SHIFT_W-1:0] rsp_shift;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  lsd_rsqrt #(
      .TAG_W(TAG_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .req_valid(req_valid),
      .req_tag  (req_tag),
      .req_norm (req_norm),
      .rsp_valid(rsp_valid),
      .rsp_tag  (rsp_tag),
      .rsp_w    (rsp_w),
      .rsp_shift(rsp_shift)
  );

  logic            [       NORM_W-1:0] norms        [$];
  logic            [      RSQRT_W-1:0] expect_w     [$];
  logic            [RSQRT_SHIFT_W-1:0] expect_shift [$];
  int unsigned                         pending      [$];
  longint unsigned                     pending_cycle[$];
  longint unsigned                     cycle;
  int unsigned                         errors;
  int unsigned                         checked;
  bit                                  driving_done;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    string path;
    int file;
    logic [NORM_W-1:0] norm;
    logic [RSQRT_W-1:0] w;
    logic [RSQRT_SHIFT_W-1:0] shift;
    cycle = 0;
    errors = 0;
    checked = 0;
    driving_done = 1'b0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_tag = '0;
    req_norm = '0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "FAIL: +cases= is required");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL: cannot open %s", path);
    while ($fscanf(
        file, "%h %h %h", norm, w, shift
    ) == 3) begin
      norms.push_back(norm);
      expect_w.push_back(w);
      expect_shift.push_back(shift);
    end
    if (!$feof(file)) $fatal(1, "FAIL: unparsed line after case %0d", norms.size());
    $fclose(file);
    if (norms.size() == 0) $fatal(1, "FAIL: no cases");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int unsigned number = 0; number < norms.size(); number++) begin
      req_valid = 1'b1;
      req_tag   = TAG_W'(number);
      req_norm  = norms[number];
      @(posedge clk);
      pending.push_back(number);
      pending_cycle.push_back(cycle);
      @(negedge clk);
    end
    req_valid = 1'b0;
    repeat (RSQRT_LATENCY + 4) @(posedge clk);
    driving_done = 1'b1;
  end

  always begin
    @(posedge clk);
    if (rsp_valid) begin
      if (pending.size() == 0) begin
        errors++;
        $display("ERROR: answer without a request at cycle %0d", cycle);
      end else begin
        int unsigned number;
        longint unsigned sent;
        number = pending.pop_front();
        sent   = pending_cycle.pop_front();
        checked++;
        if ((cycle - sent != longint'(RSQRT_LATENCY)) || (rsp_tag != TAG_W'(number)) ||
            (rsp_w != expect_w[number]) || (rsp_shift != expect_shift[number])) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR: n=%h got w=%h s=%0d tag=%0d after %0d cycles, expected w=%h s=%0d",
                     norms[number], rsp_w, rsp_shift, rsp_tag, cycle - sent, expect_w[number],
                     expect_shift[number]);
          end
        end
      end
    end
  end

  initial begin
    wait (driving_done);
    if (pending.size() != 0 || checked != norms.size()) begin
      errors++;
      $display("ERROR: %0d of %0d requests answered", checked, norms.size());
    end
    $display("rsqrt cases checked %0d, one per cycle, latency %0d", checked, RSQRT_LATENCY);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

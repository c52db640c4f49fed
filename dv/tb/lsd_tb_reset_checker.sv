// Reset rule at the ports of lsd_top, bound into it by the top-level testbench
module lsd_tb_reset_checker (
    input logic clk,
    input logic rst_n,
    input logic pready,
    input logic s_axis_chan_tready,
    input logic s_axis_vec_tready,
    input logic m_axis_llr_tvalid,
    input logic irq
);

  int errors = 0;
  int edges = 0;
  int reset_cycles = 0;
  realtime rise_time = -1.0;

  function automatic void error(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %m: %s at %0t", message, $realtime);
  endfunction

  initial forever begin
    @(posedge clk);
    rise_time = $realtime;
  end

  // rst_n may change only in the time step of a rising clock edge, as a register's output does.
  // We look after a picosecond, so the edge of that time step has been recorded whatever the
  // order of the two processes. A change before the clock starts is the power-on reset.
  initial forever begin
    realtime changed;
    @(rst_n);
    changed = $realtime;
    #1ps;
    if (rise_time >= 0.0) begin
      edges++;
      if (rise_time != changed)
        error($sformatf("rst_n changed to %b away from a rising clock edge", rst_n));
    end
  end

  // Every cycle closed with rst_n low has each ready, valid, pready and irq low, so no port
  // completes a handshake in it
  initial forever begin
    @(posedge clk);
    if (!rst_n) begin
      reset_cycles++;
      if (s_axis_chan_tready !== 1'b0 || s_axis_vec_tready !== 1'b0 || m_axis_llr_tvalid !== 1'b0
          || pready !== 1'b0 || irq !== 1'b0)
        error($sformatf(
              "chan_tready=%b vec_tready=%b llr_tvalid=%b pready=%b irq=%b in a cycle in reset",
              s_axis_chan_tready,
              s_axis_vec_tready,
              m_axis_llr_tvalid,
              pready,
              irq
              ));
    end
  end

  // Nor does any model of the testbench count one. The models record a handshake at the edge
  // itself, so the counts are compared a little after it.
  initial begin
    automatic int previous[4] = '{0, 0, 0, 0};
    forever begin
      automatic bit in_reset;
      automatic int counts[4];
      @(posedge clk);
      in_reset = !rst_n;
      #50ps;
      counts[0] = lsd_tb.chan_source.accepted();
      counts[1] = lsd_tb.vec_source.accepted();
      counts[2] = lsd_tb.llr_sink.received();
      counts[3] = lsd_tb.apb.transfers;
      if (in_reset && counts != previous)
        error($sformatf(
              "handshake counted in reset: channel %0d to %0d, vector %0d to %0d, LLR %0d to %0d, APB %0d to %0d",
              previous[0],
              counts[0],
              previous[1],
              counts[1],
              previous[2],
              counts[2],
              previous[3],
              counts[3]
              ));
      previous = counts;
    end
  end

  function automatic void report();
    $display("lsd_tb_reset_checker: %0d changes of rst_n after the clock started, %0d cycles in reset checked, %0d failures",
             edges, reset_cycles, errors);
  endfunction

endmodule

bind lsd_top lsd_tb_reset_checker u_tb_reset_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pready(pready),
    .s_axis_chan_tready(s_axis_chan_tready),
    .s_axis_vec_tready(s_axis_vec_tready),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .irq(irq)
);

// Reset rule at the ports of the decoder top, bound into it by the testbench
module lsd_ldpc_reset_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic s_axis_llr_tready,
    input logic m_axis_bits_tvalid,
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

  // Every cycle closed with rst_n low has s_axis_llr_tready, m_axis_bits_tvalid, pready and irq
  // low, so neither stream nor the bus completes a transfer in it
  initial forever begin
    @(posedge clk);
    if (!rst_n) begin
      reset_cycles++;
      if (s_axis_llr_tready !== 1'b0 || m_axis_bits_tvalid !== 1'b0 || pready !== 1'b0
          || irq !== 1'b0)
        error($sformatf("llr_tready=%b bits_tvalid=%b pready=%b irq=%b in a cycle in reset",
                        s_axis_llr_tready, m_axis_bits_tvalid, pready, irq));
      if (psel && penable && pready) error("APB access completed in a cycle in reset");
    end
  end

  // Nor does the source or the sink count a handshake. They record one at the edge itself, so the
  // counts are compared a little after it. The APB master keeps no count, and its accesses end
  // only with pready, which is checked above.
  initial begin
    automatic int previous[2] = '{0, 0};
    forever begin
      automatic bit in_reset;
      automatic int counts[2];
      @(posedge clk);
      in_reset = !rst_n;
      #50ps;
      counts[0] = tb_lsd_ldpc.llr_source.accepted();
      counts[1] = tb_lsd_ldpc.bits_sink.received();
      if (in_reset && counts != previous)
        error($sformatf("handshake counted in reset: input %0d to %0d, output %0d to %0d",
                        previous[0], counts[0], previous[1], counts[1]));
      previous = counts;
    end
  end

  function automatic void report();
    $display("lsd_ldpc_reset_checker: %0d changes of rst_n after the clock started, %0d cycles in reset checked, %0d failures",
             edges, reset_cycles, errors);
  endfunction

endmodule

bind lsd_ldpc_top lsd_ldpc_reset_checker u_tb_reset_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .s_axis_llr_tready(s_axis_llr_tready),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .irq(irq)
);

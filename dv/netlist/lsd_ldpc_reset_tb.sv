// Reset of a decoder netlist from an unknown state, with every control output checked afterwards

module lsd_ldpc_reset_tb;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 256;

  logic clk;
  logic rst_n;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;
  logic [255:0] s_axis_llr_tdata;
  logic s_axis_llr_tlast;
  logic [4:0] s_axis_llr_tuser;
  logic m_axis_bits_tvalid;
  logic m_axis_bits_tready;
  logic [127:0] m_axis_bits_tdata;
  logic m_axis_bits_tlast;
  logic [23:0] m_axis_bits_tuser;
  logic irq;

  lsd_ldpc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .s_axis_llr_tlast(s_axis_llr_tlast),
      .s_axis_llr_tuser(s_axis_llr_tuser),
      .m_axis_bits_tvalid(m_axis_bits_tvalid),
      .m_axis_bits_tready(m_axis_bits_tready),
      .m_axis_bits_tdata(m_axis_bits_tdata),
      .m_axis_bits_tlast(m_axis_bits_tlast),
      .m_axis_bits_tuser(m_axis_bits_tuser),
      .irq(irq)
  );

  // Control outputs
  typedef struct {
    string name;
    logic  value;
  } control_t;

  function automatic bit check_controls(int cycle);
    control_t controls[6];
    bit known = 1;
    controls[0] = '{"s_axis_llr_tready", s_axis_llr_tready};
    controls[1] = '{"m_axis_bits_tvalid", m_axis_bits_tvalid};
    controls[2] = '{"m_axis_bits_tlast", m_axis_bits_tlast};
    controls[3] = '{"pready", pready};
    controls[4] = '{"pslverr", pslverr};
    controls[5] = '{"irq", irq};
    foreach (controls[i]) begin
      if ($isunknown(controls[i].value)) begin
        $display("lsd_ldpc_reset_tb: FAIL cycle %0d after reset %s is %b", cycle,
                 controls[i].name, controls[i].value);
        known = 0;
      end
    end
    return known;
  endfunction

  initial begin
    clk = 1'b0;
    #2ns;
    forever #1.25 clk = ~clk;
  end

  // Every input starts unknown. The bus controls go idle with the reset, while data, address and
  // user fields stay unknown throughout.
  initial begin : main
    automatic int failures = 0;

    rst_n = 1'bx;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = 'x;
    {s_axis_llr_tvalid, s_axis_llr_tdata, s_axis_llr_tlast, s_axis_llr_tuser} = 'x;
    m_axis_bits_tready = 1'bx;
    repeat (2) @(posedge clk);

    #0.5ns;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    s_axis_llr_tvalid = 1'b0;
    m_axis_bits_tready = 1'b1;
    repeat (ResetCycles) @(posedge clk);

    #0.5ns;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      if (!check_controls(cycle)) failures++;
    end

    if (failures != 0)
      $fatal(1, "lsd_ldpc_reset_tb: control outputs unknown in %0d of %0d cycles", failures,
             CheckCycles);
    $display("lsd_ldpc_reset_tb: PASS, every control output known in the %0d cycles after reset",
             CheckCycles);
    $finish;
  end

endmodule

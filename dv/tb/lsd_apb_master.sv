// APB4 master with blocking read and write tasks
module lsd_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // Wait states and completed transfers
  int wait_cycles = 0;
  int transfers = 0;

  initial begin
    paddr   = 'x;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
    pprot   = 'x;
  end

  // One transfer, starting after the next clock edge. Outputs are driven with blocking
  // assignments a short skew after the edge, because the simulator can drop the second of two
  // nonblocking assignments that one suspended process makes to a signal in a time step.
  task automatic transfer(input logic [11:0] address, input logic is_write, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output logic error);
    @(posedge clk);
    while (!rst_n) @(posedge clk);
    #100ps;

    // Setup phase
    paddr   = address;
    pwrite  = is_write;
    pwdata  = is_write ? data : 'x;
    pstrb   = is_write ? strobe : 4'b0000;
    pprot   = 3'b000;
    psel    = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #100ps;

    // Access phase
    penable = 1'b1;
    @(posedge clk);
    while (!pready) begin
      wait_cycles++;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    transfers++;
    #100ps;

    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 'x;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
  endtask

  // Transfer started in reset: its access phase is held while rst_n is low, where pready must
  // stay low. With hold_access the access phase runs on across the release, so cycle 0 is part of
  // it. Otherwise a new setup phase starts as the reset is released, in cycle 0. waits counts the
  // cycles of the access phase from cycle 0 on with pready low.
  task automatic access_across_reset(input logic [11:0] address, input logic is_write,
                                     input logic [31:0] data, input bit hold_access,
                                     output logic [31:0] read_data, output logic error,
                                     output int ready_in_reset, output int waits);
    ready_in_reset = 0;
    waits = 0;
    paddr   = address;
    pwrite  = is_write;
    pwdata  = is_write ? data : 'x;
    pstrb   = is_write ? 4'b1111 : 4'b0000;
    pprot   = 3'b000;
    psel    = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #100ps;
    penable = 1'b1;
    while (!rst_n) begin
      @(posedge clk or posedge rst_n);
      if (!rst_n && pready) ready_in_reset++;
    end

    if (!hold_access) begin
      penable = 1'b0;
      @(posedge clk);
      #100ps;
      penable = 1'b1;
    end
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    transfers++;
    #100ps;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 'x;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused_data;
    transfer(address, 1'b1, data, 4'b1111, unused_data, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    transfer(address, 1'b0, 32'h0, 4'b0000, data, error);
  endtask

  // Protocol
  logic transfer_open;
  logic [19:0] request;
  logic ready_unknown;
  logic response_unknown;

  assign transfer_open = psel && !(penable && pready);
  assign request = {paddr, pwrite, pstrb, pprot};
  assign ready_unknown = $isunknown(pready);
  assign response_unknown = $isunknown(pslverr) || (!pwrite && $isunknown(prdata));

  property enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty

  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  property request_stable;
    @(posedge clk) disable iff (!rst_n) transfer_open |=> $stable(
        request
    );
  endproperty

  property write_data_stable;
    @(posedge clk) disable iff (!rst_n) transfer_open && pwrite |=> $stable(
        pwdata
    );
  endproperty

  property ready_known;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !ready_unknown;
  endproperty

  property response_known;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !response_unknown;
  endproperty

  assert_enable :
  assert property (enable_needs_select)
  else $error("%m: penable without psel");

  assert_access :
  assert property (setup_then_access)
  else $error("%m: setup phase not followed by an access phase");

  assert_stable :
  assert property (request_stable)
  else $error("%m: request changed during a transfer");

  assert_write_data :
  assert property (write_data_stable)
  else $error("%m: write data changed during a transfer");

  assert_ready :
  assert property (ready_known)
  else $error("%m: unknown pready in the access phase");

  assert_response :
  assert property (response_known)
  else $error("%m: unknown pslverr or prdata at the end of a transfer");

endmodule

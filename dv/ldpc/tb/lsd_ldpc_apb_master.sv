// APB4 master with blocking read and write tasks
module lsd_ldpc_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle,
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

  // Cycle of the last completed access phase
  longint access_cycle = 0;
  int wait_cycles = 0;

  // Where a transfer called in reset places its setup phase: after the first clock edge that
  // follows the rise of rst_n (SetupCycle1), as rst_n rises (SetupCycle0) or at once
  // (SetupInReset), so that its access phase also starts in reset and runs across the release
  localparam int SetupCycle1 = 0;
  localparam int SetupCycle0 = 1;
  localparam int SetupInReset = 2;
  int reset_setup = SetupCycle1;

  initial begin
    paddr   = 'x;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
    pprot   = 'x;
  end

  task automatic idle();
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 'x;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
  endtask

  // One transfer. Outputs change a short skew after the clock edge. Called in reset, the setup
  // phase starts as reset_setup says.
  task automatic transfer(input logic [11:0] address, input logic is_write, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output logic error);
    if (!rst_n && reset_setup == SetupCycle0) begin
      @(posedge rst_n);
    end else if (rst_n || reset_setup != SetupInReset) begin
      if (!rst_n) @(posedge rst_n);
      @(posedge clk);
      #100ps;
    end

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
    access_cycle = longint'(cycle);
    read_data = prdata;
    error = pslverr;
    #100ps;
    idle();
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused_data;
    transfer(address, 1'b1, data, 4'b1111, unused_data, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    transfer(address, 1'b0, 32'h0, 4'b0000, data, error);
  endtask

  // A write whose access phase is placed in cycle access, out of reset. It must be called by
  // cycle access - 2, because the setup phase starts a skew after the edge that opens
  // access - 1. A wait state moves the access phase on, which the caller sees in access_cycle.
  task automatic write_at(input logic [11:0] address, input logic [31:0] data,
                          input longint access, output logic error);
    logic [31:0] unused_data;
    if (!rst_n || longint'(cycle) > access - 2)
      $fatal(1, "%m: an access phase in cycle %0d cannot be placed from cycle %0d", access, cycle);
    while (longint'(cycle) < access - 2) begin
      @(posedge clk);
      #100ps;
    end
    transfer(address, 1'b1, data, 4'b1111, unused_data, error);
  endtask

  // Protocol
  logic transfer_open;
  logic [19:0] request;

  assign transfer_open = psel && !(penable && pready);
  assign request = {paddr, pwrite, pstrb, pprot};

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

  property response_known;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
        {pready, pslverr}
    );
  endproperty

  property read_data_known;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready && !pwrite |-> !$isunknown(
        prdata
    );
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

  assert_response :
  assert property (response_known)
  else $error("%m: unknown pready or pslverr in the access phase");

  assert_read_data :
  assert property (read_data_known)
  else $error("%m: unknown prdata at the end of a read");

endmodule

// APB4 master for the unit testbenches
`timescale 1ns / 1ps

module lsd_apb_bfm
  import lsd_pkg::*;
#(
    parameter realtime SETTLE = 0.3ns
) (
    input  logic                  clk,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  // Cycles the last access spent in its access phase
  int unsigned wait_cycles;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Setup phase from the current falling edge, access phase from the next. Returns on the
  // falling edge after the completing rising edge with the bus idle, so calls run back to back.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                          output logic [APB_DATA_W-1:0] rdata, output logic error);
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    pprot   = 3'($urandom);
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    forever begin
      #(SETTLE);
      if (pready) break;
      @(negedge clk);
      wait_cycles++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [3:0] strobe, output logic error);
    logic [APB_DATA_W-1:0] unused_rdata;
    transfer(1'b1, addr, data, strobe, unused_rdata, error);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic error);
    transfer(1'b0, addr, '0, 4'b0000, data, error);
  endtask

endmodule

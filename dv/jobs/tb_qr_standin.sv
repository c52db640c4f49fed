// QR unit stand-in: one item every 16 cycles, markers returned in order after a fixed delay
`timescale 1ns / 1ps

module tb_qr_standin
  import lsd_pkg::*;
#(
    parameter int unsigned DONE_DELAY = 40
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic hold,

    input  logic       qr_in_valid,
    output logic       qr_in_ready,
    input  lsd_qr_in_t qr_in,

    output logic qr_done_valid,
    output logic qr_done_bank
);

  typedef struct {
    lsd_qr_in_t  item;
    int unsigned cycle;
  } received_t;

  typedef struct {
    logic        bank;
    int unsigned due;
  } pending_t;

  received_t received[$];
  pending_t pending[$];
  int unsigned cycle;
  int unsigned cooldown;

  initial begin
    qr_in_ready   = 1'b0;
    qr_done_valid = 1'b0;
    qr_done_bank  = 1'b0;
    cycle         = 0;
    cooldown      = 0;
    forever begin
      @(posedge clk);
      cycle++;
      qr_done_valid <= 1'b0;

      if (!rst_n || flush) begin
        pending.delete();
        cooldown = 0;
      end else begin
        if (qr_in_valid && qr_in_ready) begin
          received.push_back('{item: qr_in, cycle: cycle});
          if (qr_in.marker) pending.push_back('{bank: qr_in.bank, due: cycle + DONE_DELAY});
          cooldown = QR_STEP_CYCLES - 1;
        end else if (cooldown != 0) begin
          cooldown--;
        end
        if (pending.size() != 0 && pending[0].due <= cycle) begin
          qr_done_valid <= 1'b1;
          qr_done_bank  <= pending[0].bank;
          void'(pending.pop_front());
        end
      end

      qr_in_ready <= rst_n && !hold && !flush && cooldown == 0;
    end
  end

endmodule

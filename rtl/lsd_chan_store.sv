// Channel store: two banks of channel entries and their loaded flags
//
// The QR unit writes entries and sets their flags, and the dispatcher reads one entry per vector.
// A read issued in an advance cycle lands in the output register two advance cycles later. The
// RAM data is only valid in the cycle after the read, so a holding register takes it there even
// in a freeze, and the output register loads from the holding register when advance returns.
module lsd_chan_store
  import lsd_pkg::*;
#(
    parameter int unsigned STORE_DEPTH = 1024,
    localparam int unsigned ADDR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [STORE_LEAVES-1:0] advance,
    input logic flush,

    // Writes from the QR unit
    input  logic          [1:0] bank_clear,
    input  logic                qr_wr_valid,
    input  lsd_store_wr_t       qr_wr,
    output logic                err_dup,

    // Reads from the dispatcher
    input  logic                        store_rd_valid,
    input  logic                        store_rd_bank,
    input  logic            [SUB_W-1:0] store_rd_subcarrier,
    output logic                        store_valid,
    output lsd_chan_entry_t             store_entry,
    output logic                        store_loaded
);

  localparam int unsigned NUM_BANKS = 2;

  logic rd_fire;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;

  logic [NUM_BANKS-1:0] ram_rd_en;
  logic [NUM_BANKS-1:0] ram_wr_en;
  logic [NUM_BANKS-1:0][ADDR_W-1:0] ram_addr;
  logic [NUM_BANKS-1:0][CHAN_ENTRY_W-1:0] ram_rd_data;

  logic [NUM_BANKS-1:0][STORE_DEPTH-1:0] loaded_q;
  logic err_dup_q;

  logic rd_done_q;
  logic rd_bank_q;
  lsd_chan_entry_t rd_data;
  lsd_chan_entry_t hold_q;

  logic read_valid_s1_q;
  logic read_loaded_s1_q;

  logic store_valid_q;
  lsd_chan_entry_t store_entry_q;
  logic store_loaded_q;

  assign rd_fire = store_rd_valid && advance && !flush;
  assign rd_addr = ADDR_W'(store_rd_subcarrier);
  assign wr_addr = ADDR_W'(qr_wr.subcarrier);

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign ram_rd_en[b] = rd_fire && (store_rd_bank == 1'(b));
    assign ram_wr_en[b] = qr_wr_valid && (qr_wr.bank == 1'(b));
    assign ram_addr[b]  = ram_wr_en[b] ? wr_addr : rd_addr;

    lsd_ram_sp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(CHAN_ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (ram_rd_en[b]),
        .wr_en  (ram_wr_en[b]),
        .addr   (ram_addr[b]),
        .wr_data(qr_wr.entry),
        .rd_data(ram_rd_data[b])
    );
  end

  // Loaded flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_clear[b]) begin
          loaded_q[b] <= '0;
        end
      end
      if (qr_wr_valid) begin
        loaded_q[qr_wr.bank][wr_addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_dup_q <= 1'b0;
    end else begin
      err_dup_q <= qr_wr_valid && loaded_q[qr_wr.bank][wr_addr] && !bank_clear[qr_wr.bank];
    end
  end

  assign err_dup = err_dup_q;

  // RAM data valid in the cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      rd_bank_q <= store_rd_bank;
    end
  end

  assign rd_data = ram_rd_data[rd_bank_q];

  // Holding register, loaded whatever advance is
  always_ff @(posedge clk) begin
    if (rd_done_q) begin
      hold_q <= rd_data;
    end
  end

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1_q <= 1'b0;
    end else if (flush) begin
      read_valid_s1_q <= 1'b0;
    end else if (advance) begin
      read_valid_s1_q <= store_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      read_loaded_s1_q <= loaded_q[store_rd_bank][rd_addr];
    end
  end

  // Output register, from the RAM right after the read or from the holding register after a
  // freeze
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else if (flush) begin
      store_valid_q <= 1'b0;
    end else if (advance) begin
      store_valid_q <= read_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && read_valid_s1_q) begin
      store_entry_q  <= rd_done_q ? rd_data : hold_q;
      store_loaded_q <= read_loaded_s1_q;
    end
  end

  assign store_valid  = store_valid_q;
  assign store_entry  = store_entry_q;
  assign store_loaded = store_loaded_q;

endmodule

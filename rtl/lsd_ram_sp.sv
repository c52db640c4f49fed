// Single-port RAM wrapper
//
// Read data is valid only in the cycle after a read. The simulation model inverts it in every
// other cycle, so a reader that relies on held data fails in simulation. Synthesis keeps arrays of
// up to 4,096 bits in flops and builds larger ones from a tile of 256 x 256 macros.
module lsd_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 752,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Only the simulation model and the checker use the reset, the macros have none
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              rd_en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS

  localparam int unsigned FLOP_LIMIT = 4096;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[addr];
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [PAD_W-1:0] wr_data_padded;
    logic [ROWS-1:0][PAD_W-1:0] row_data;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    assign wr_data_padded = PAD_W'(wr_data);

    // Macro tile
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = (rd_en || wr_en) && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (rd_en) begin
        row_q <= row;
      end
    end

    // One compare per row, so that a row count that is not a power of two is never read past
    logic [WIDTH-1:0] rd_row;

    always_comb begin
      rd_row = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (row_q == ROW_W'(r)) begin
          rd_row = row_data[r][WIDTH-1:0];
        end
      end
    end

    assign rd_data = rd_row;

  end

`else

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;
  logic rd_done_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem_q[addr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_en;
    end
  end

  // The macro's output is only defined in the cycle after a read. We invert the data in every
  // other cycle, so that a reader that samples it late fails here and not on silicon.
  assign rd_data = rd_done_q ? rd_data_q : ~rd_data_q;

`endif

endmodule

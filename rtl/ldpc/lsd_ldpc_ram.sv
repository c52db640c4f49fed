// One-read one-write RAM wrapper
//
// Read data come in the cycle after a read. With READ_HOLD set they hold until the next read,
// otherwise they are defined only in that one cycle. Arrays of up to 4,096 bits are flops, whose
// read register holds in either setting. A larger array is a tile of the one register-file macro
// of the platform that gives the smallest footprint, chosen at elaboration. A read of the word
// that is written in the same cycle returns undefined data, and the checker flags it.
module lsd_ldpc_ram #(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned WIDTH     = 46,
    parameter  bit          READ_HOLD = 1'b1,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // Macro footprints with the 2 um halo that layout keeps around every macro, in thousandths of
  // a square micrometre, from the platform's LEF files. The halo makes a tile of few large macros
  // win over one of many small ones of about the same area.
  localparam int unsigned FOOTPRINT_32X46 = (6080 + 4000) * (16800 + 4000) / 1000;
  localparam int unsigned FOOTPRINT_64X64 = (8360 + 4000) * (28000 + 4000) / 1000;

  function automatic int unsigned tile_area(int unsigned macro_depth, int unsigned macro_width,
                                            int unsigned macro_area);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width) *
        macro_area;
  endfunction

  localparam int unsigned TILE_32X46 = tile_area(32, 46, FOOTPRINT_32X46);
  localparam int unsigned TILE_64X64 = tile_area(64, 64, FOOTPRINT_64X64);

  // The platform's 128 x 64 register file is not used. Its M4 supply rails end 24 nm from its
  // pins, and the router left hundreds of spacing violations at the pins of most of them.
  localparam int unsigned MACRO_32X46 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO = (TILE_32X46 <= TILE_64X64) ? MACRO_32X46 : MACRO_64X64;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_q  [DEPTH];
    logic [WIDTH-1:0] read_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem_q[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_q <= mem_q[read_address];
      end
    end

    assign read_data = read_q;

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = (MACRO == MACRO_32X46) ? 32 : 64;
    localparam int unsigned MACRO_WIDTH = (MACRO == MACRO_32X46) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] read_word;
    logic [MACRO_ADDR_W-1:0] write_word;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [PAD_W-1:0] write_data_padded;
    // The pad bits of the last macro column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PAD_W-1:0] row_data;
    /* verilator lint_on UNUSEDSIGNAL */

    logic [ROW_W-1:0] read_row_q;
    logic [WIDTH-1:0] read_fresh;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign read_word  = read_address[MACRO_ADDR_W-1:0];
      assign write_word = write_address[MACRO_ADDR_W-1:0];
      assign read_row   = ROW_W'(read_address >> MACRO_ADDR_W);
      assign write_row  = ROW_W'(write_address >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign read_word  = MACRO_ADDR_W'(read_address);
      assign write_word = MACRO_ADDR_W'(write_address);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    assign write_data_padded = PAD_W'(write_data);

    // Macro tile
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read  = read_enable && (read_row == ROW_W'(r));
      assign row_write = write_enable && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_word),
              .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_word),
              .wdata_in (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_word),
              .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_word),
              .wdata_in (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Read row. It needs no reset, because the read data are undefined before the first read.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    // One compare per row, so that a row count that is not a power of two is never read past
    always_comb begin
      read_fresh = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (read_row_q == ROW_W'(r)) begin
          read_fresh = row_data[r][WIDTH-1:0];
        end
      end
    end

    // The macro's output is defined only in the cycle after a read, so a user that reads the
    // data later gets a copy. Neither flop needs a reset, for the reason given above.
    if (READ_HOLD) begin : g_hold
      logic read_done_q;
      logic [WIDTH-1:0] read_hold_q;

      always_ff @(posedge clk) begin
        read_done_q <= read_enable;
      end

      always_ff @(posedge clk) begin
        if (read_done_q) begin
          read_hold_q <= read_fresh;
        end
      end

      assign read_data = read_done_q ? read_fresh : read_hold_q;
    end else begin : g_fresh
      assign read_data = read_fresh;
    end

  end

endmodule

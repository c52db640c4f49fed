// RAM wrapper against a testbench memory: read data in the cycle after the read, and with the
// hold set, held until the next one
module tb_ram #(
    parameter int DEPTH      = 24,
    parameter int WIDTH      = 810,
    parameter bit READ_HOLD  = 1'b1,
    parameter int NUM_CYCLES = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk;
  logic read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;

  lsd_ldpc_ram #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .READ_HOLD(READ_HOLD)
  ) dut (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic [WIDTH-1:0] memory[DEPTH];
  bit written[DEPTH];

  int errors;
  int checks;
  int held_checks;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    int seed;
    bit expect_valid;
    bit expect_fresh;
    logic [WIDTH-1:0] expected;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    held_checks = 0;
    expect_valid = 1'b0;
    expect_fresh = 1'b0;
    expected = '0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;

    repeat (NUM_CYCLES) begin
      @(negedge clk);

      // Data of the last read, fresh or held. Without the hold, only fresh data are defined.
      if (expect_valid && (expect_fresh || READ_HOLD)) begin
        checks++;
        if (!expect_fresh) held_checks++;
        if (read_data !== expected) begin
          if (errors < 10) begin
            $display("cycle %0t: read data differ from the memory (%s)", $time,
                     expect_fresh ? "fresh" : "held");
          end
          errors++;
        end
      end

      // Reads and writes in bursts and gaps, never both on one word
      read_enable = $urandom_range(0, 2) == 0;
      write_enable = $urandom_range(0, 1) == 0;
      read_address = ADDR_W'($urandom_range(0, DEPTH - 1));
      write_address = ADDR_W'($urandom_range(0, DEPTH - 1));
      write_data = random_word();
      if (read_enable && write_enable && read_address == write_address) begin
        write_enable = 1'b0;
      end

      @(posedge clk);
      if (read_enable) begin
        expect_valid = written[read_address];
        expected = memory[read_address];
      end
      expect_fresh = read_enable;
      if (write_enable) begin
        memory[write_address]  = write_data;
        written[write_address] = 1'b1;
      end
    end

    $display("%0d checks, %0d of held data", checks, held_checks);
    if (errors != 0 || checks == 0 || (READ_HOLD && held_checks == 0)) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

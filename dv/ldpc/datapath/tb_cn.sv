// Check-node lanes against the minima, index, sign product and parity taken from the whole list
// of rows folded into each state set, before and after the layer close
module tb_cn #(
    parameter int NUM_CYCLES = 20000
);
  import lsd_ldpc_pkg::*;

  logic clk;

  logic update_valid;
  logic [SET_W-1:0] update_set;
  logic update_first;
  logic [POSITION_W-1:0] update_position;
  app_row_t update_q;
  bit_row_t update_hard;
  logic [SET_W-1:0] write_set;
  logic [Z_MAX-1:0][MSG_W-1:0] write_scaled_min1;
  logic [Z_MAX-1:0][MSG_W-1:0] write_scaled_min2;
  logic [Z_MAX-1:0][POSITION_W-1:0] write_index;
  bit_row_t write_sign;
  logic close_valid;
  logic [SET_W-1:0] close_set;
  logic [Z_MAX-1:0][MSG_W-1:0] close_scaled_min1;
  logic [Z_MAX-1:0][MSG_W-1:0] close_scaled_min2;
  logic [Z_MAX-1:0][POSITION_W-1:0] close_index;
  bit_row_t close_sign;
  bit_row_t close_parity;

  lsd_ldpc_cn dut (
      .clk              (clk),
      .update_valid     (update_valid),
      .update_set       (update_set),
      .update_first     (update_first),
      .update_position  (update_position),
      .update_q         (update_q),
      .update_hard      (update_hard),
      .write_set        (write_set),
      .write_scaled_min1(write_scaled_min1),
      .write_scaled_min2(write_scaled_min2),
      .write_index      (write_index),
      .write_sign       (write_sign),
      .close_valid      (close_valid),
      .close_set        (close_set),
      .close_scaled_min1(close_scaled_min1),
      .close_scaled_min2(close_scaled_min2),
      .close_index      (close_index),
      .close_sign       (close_sign),
      .close_parity     (close_parity)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Rows folded into each set since its first read, and whether the layer was closed
  app_row_t folded_q[STATE_SETS][$];
  bit_row_t folded_hard[STATE_SETS][$];
  int weight[STATE_SETS];
  bit closed[STATE_SETS];

  int errors;
  int checks;
  int ties;
  int closes;

  function automatic int scale(int magnitude);
    return (3 * magnitude + 2) >> 2;
  endfunction

  function automatic int magnitude_of(app_t value);
    int magnitude;
    magnitude = (value < 0) ? -int'(value) : int'(value);
    return (magnitude > MAG_MAX) ? MAG_MAX : magnitude;
  endfunction

  function automatic app_t random_q();
    int pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0: return app_t'($urandom_range(0, 6) - 3);
      1: return app_t'($urandom_range(0, 40) - 20);
      2: return app_t'($urandom_range(0, 1022) - 511);
      default: return ($urandom_range(0, 1) == 1) ? app_t'(511) : app_t'(-511);
    endcase
  endfunction

  // One lane of one set against its list. The minima on the write port are raw until the close
  // and scaled after it, and the close port always scales.
  task automatic check_lane(int set, int r, bit scaled, logic [MSG_W-1:0] min1_out,
                            logic [MSG_W-1:0] min2_out, logic [POSITION_W-1:0] index, logic sign,
                            logic parity, bit with_parity);
    int count;
    int min1;
    int min2;
    int first;
    int want1;
    int want2;
    bit product;
    bit odd;

    count = folded_q[set].size();
    if (count == 0) return;
    min1 = MAG_MAX + 1;
    first = 0;
    product = 1'b0;
    odd = 1'b0;
    for (int j = 0; j < count; j++) begin
      if (magnitude_of(folded_q[set][j][r]) < min1) begin
        min1  = magnitude_of(folded_q[set][j][r]);
        first = j;
      end
      product ^= folded_q[set][j][r] < 0;
      odd ^= folded_hard[set][j][r];
    end
    min2 = MAG_MAX + 1;
    for (int j = 0; j < count; j++) begin
      if (j != first && magnitude_of(folded_q[set][j][r]) < min2) begin
        min2 = magnitude_of(folded_q[set][j][r]);
      end
    end
    if (count >= 2 && min1 == min2) ties++;
    want1 = scaled ? scale(min1) : min1;
    want2 = scaled ? scale(min2) : min2;

    checks++;
    if (int'(min1_out) != want1 || int'(index) != first || sign != product ||
        (with_parity && parity != odd) || (count >= 2 && int'(min2_out) != want2)) begin
      if (errors < 10) begin
        $display("set %0d lane %0d after %0d rows: min1 %0d/%0d min2 %0d/%0d index %0d/%0d", set,
                 r, count, min1_out, want1, min2_out, want2, index, first);
      end
      errors++;
    end
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    ties = 0;
    closes = 0;
    update_valid = 1'b0;
    close_valid = 1'b0;
    write_set = '0;
    close_set = '0;
    for (int k = 0; k < STATE_SETS; k++) begin
      weight[k] = 0;
      closed[k] = 1'b1;
    end

    repeat (NUM_CYCLES) begin
      logic [SET_W-1:0] set;
      logic [SET_W-1:0] full;

      @(negedge clk);

      // Both read ports on every set. After its close a set is checked on the write port alone.
      for (int k = 0; k < STATE_SETS; k++) begin
        write_set = SET_W'(k);
        close_set = SET_W'(k);
        #1;
        for (int r = 0; r < Z_MAX; r++) begin
          check_lane(k, r, closed[k], write_scaled_min1[r], write_scaled_min2[r], write_index[r],
                     write_sign[r], 1'b0, 1'b0);
          if (!closed[k]) begin
            check_lane(k, r, 1'b1, close_scaled_min1[r], close_scaled_min2[r], close_index[r],
                       close_sign[r], close_parity[r], 1'b1);
          end
        end
      end

      // Close a full set now and then, and fold the next row into a random set that is not
      // full, starting a new layer there after its close
      close_valid = 1'b0;
      full = '0;
      for (int k = 0; k < STATE_SETS; k++) begin
        if (!closed[k] && folded_q[k].size() == weight[k] && $urandom_range(0, 1) == 1) begin
          close_valid = 1'b1;
          full = SET_W'(k);
        end
      end
      close_set = full;
      set = SET_W'($urandom_range(0, STATE_SETS - 1));
      update_valid = ($urandom_range(0, 7) != 0) &&
          (closed[set] || folded_q[set].size() < weight[set]);
      update_set = set;
      update_first = closed[set];
      update_position = update_first ? '0 : POSITION_W'(folded_q[set].size());
      for (int r = 0; r < Z_MAX; r++) begin
        update_q[r] = random_q();
      end
      update_hard = Z_MAX'({$urandom, $urandom, $urandom});

      @(posedge clk);
      if (close_valid) begin
        closed[full] = 1'b1;
        closes++;
      end
      if (update_valid) begin
        if (update_first) begin
          folded_q[set].delete();
          folded_hard[set].delete();
          weight[set] = $urandom_range(2, MAX_WEIGHT);
          closed[set] = 1'b0;
        end
        folded_q[set].push_back(update_q);
        folded_hard[set].push_back(update_hard);
      end
    end

    $display("%0d lane checks, %0d with min1 equal to min2, %0d closes", checks, ties, closes);
    if (errors != 0 || ties == 0 || closes == 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

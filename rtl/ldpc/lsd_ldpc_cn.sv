// Check-node lanes with three state sets
//
// Each of the Z lanes keeps, per state set, the two smallest magnitudes of Q with the position of
// the smallest, the sign product and the parity of the hard decisions read. A read folds its row
// into the set named by its issue, and the first read of a layer starts the set afresh. The layer
// close takes the minima scaled by 3/4 for the record and writes them back into the set, so the
// write path reads the scaled minima with no adder in its way.
module lsd_ldpc_cn
  import lsd_ldpc_pkg::*;
(
    input logic clk,

    // Read path, stage 4
    input logic                      update_valid,
    input logic     [     SET_W-1:0] update_set,
    input logic                      update_first,
    input logic     [POSITION_W-1:0] update_position,
    input app_row_t                  update_q,
    input bit_row_t                  update_hard,

    // Write path
    input  logic     [SET_W-1:0]                 write_set,
    output logic     [Z_MAX-1:0][     MSG_W-1:0] write_scaled_min1,
    output logic     [Z_MAX-1:0][     MSG_W-1:0] write_scaled_min2,
    output logic     [Z_MAX-1:0][POSITION_W-1:0] write_index,
    output bit_row_t                             write_sign,

    // Layer close
    input  logic                                 close_valid,
    input  logic     [SET_W-1:0]                 close_set,
    output logic     [Z_MAX-1:0][     MSG_W-1:0] close_scaled_min1,
    output logic     [Z_MAX-1:0][     MSG_W-1:0] close_scaled_min2,
    output logic     [Z_MAX-1:0][POSITION_W-1:0] close_index,
    output bit_row_t                             close_sign,
    output bit_row_t                             close_parity
);

  typedef logic [Z_MAX-1:0][MAG_W-1:0] mag_row_t;
  typedef logic [Z_MAX-1:0][POSITION_W-1:0] index_row_t;

  // State sets
  mag_row_t [STATE_SETS-1:0] min1_q;
  mag_row_t [STATE_SETS-1:0] min2_q;
  index_row_t [STATE_SETS-1:0] index_q;
  bit_row_t [STATE_SETS-1:0] sign_q;
  bit_row_t [STATE_SETS-1:0] parity_q;

  mag_row_t update_old_min1;
  mag_row_t update_old_min2;
  index_row_t update_old_index;
  bit_row_t update_old_sign;
  bit_row_t update_old_parity;
  mag_row_t write_min1;
  mag_row_t write_min2;
  mag_row_t close_min1;
  mag_row_t close_min2;

  mag_row_t update_min1;
  mag_row_t update_min2;
  index_row_t update_index;
  bit_row_t update_sign;
  bit_row_t update_parity;

  function automatic logic [MSG_W-1:0] scale(logic [MAG_W-1:0] magnitude);
    logic [MAG_W+1:0] product;
    product = (MAG_W + 2)'(3) * (MAG_W + 2)'(magnitude) + (MAG_W + 2)'(2);
    return MSG_W'(product >> 2);
  endfunction

  // Selected sets, with one compare per set so that set 3 reads zero
  always_comb begin
    update_old_min1 = '0;
    update_old_min2 = '0;
    update_old_index = '0;
    update_old_sign = '0;
    update_old_parity = '0;
    write_min1 = '0;
    write_min2 = '0;
    write_index = '0;
    write_sign = '0;
    close_min1 = '0;
    close_min2 = '0;
    close_index = '0;
    close_sign = '0;
    close_parity = '0;
    for (int unsigned k = 0; k < STATE_SETS; k++) begin
      if (update_set == SET_W'(k)) begin
        update_old_min1   = min1_q[k];
        update_old_min2   = min2_q[k];
        update_old_index  = index_q[k];
        update_old_sign   = sign_q[k];
        update_old_parity = parity_q[k];
      end
      if (write_set == SET_W'(k)) begin
        write_min1  = min1_q[k];
        write_min2  = min2_q[k];
        write_index = index_q[k];
        write_sign  = sign_q[k];
      end
      if (close_set == SET_W'(k)) begin
        close_min1   = min1_q[k];
        close_min2   = min2_q[k];
        close_index  = index_q[k];
        close_sign   = sign_q[k];
        close_parity = parity_q[k];
      end
    end
  end

  // Fold one row into the selected set
  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      logic [APP_W-1:0] absolute;
      logic [MAG_W-1:0] magnitude;
      logic sign;

      sign = update_q[r][APP_W-1];
      absolute = sign ? -update_q[r] : update_q[r];
      magnitude = (absolute > APP_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : absolute[MAG_W-1:0];

      if (update_first) begin
        update_min1[r]   = magnitude;
        update_min2[r]   = MAG_W'(MAG_MAX);
        update_index[r]  = update_position;
        update_sign[r]   = sign;
        update_parity[r] = update_hard[r];
      end else begin
        update_sign[r]   = update_old_sign[r] ^ sign;
        update_parity[r] = update_old_parity[r] ^ update_hard[r];
        if (magnitude < update_old_min1[r]) begin
          update_min1[r]  = magnitude;
          update_min2[r]  = update_old_min1[r];
          update_index[r] = update_position;
        end else begin
          update_min1[r]  = update_old_min1[r];
          update_min2[r]  = (magnitude < update_old_min2[r]) ? magnitude : update_old_min2[r];
          update_index[r] = update_old_index[r];
        end
      end
    end
  end

  for (genvar k = 0; k < STATE_SETS; k++) begin : g_set
    always_ff @(posedge clk) begin
      if (update_valid && (update_set == SET_W'(k))) begin
        min1_q[k]   <= update_min1;
        min2_q[k]   <= update_min2;
        index_q[k]  <= update_index;
        sign_q[k]   <= update_sign;
        parity_q[k] <= update_parity;
      end else if (close_valid && (close_set == SET_W'(k))) begin
        min1_q[k] <= close_scaled_min1;
        min2_q[k] <= close_scaled_min2;
      end
    end
  end

  // Read ports. A closed set already holds the scaled minima.
  assign write_scaled_min1 = write_min1;
  assign write_scaled_min2 = write_min2;

  always_comb begin
    for (int unsigned r = 0; r < Z_MAX; r++) begin
      close_scaled_min1[r] = scale(close_min1[r]);
      close_scaled_min2[r] = scale(close_min2[r]);
    end
  end

endmodule

// AXI4-Stream sink that records every beat with its cycles
module lsd_axis_sink #(
    parameter int DATA_W = 256,
    parameter int USER_W = 11,
    parameter int SEED_SALT = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      63:0] cycle,
    input  logic              tvalid,
    output logic              tready,
    input  logic [DATA_W-1:0] tdata,
    input  logic [USER_W-1:0] tuser,
    input  logic              tlast
);

  // Received beats
  logic [DATA_W-1:0] beat_data[$];
  logic [USER_W-1:0] beat_user[$];
  logic beat_last[$];
  logic [63:0] present_cycle[$];
  logic [63:0] handshake_cycle[$];
  // Cycles in which a presented beat was not taken
  logic [63:0] stall_cycle[$];

  bit random_ready = 0;
  // tready stays low once this many beats were taken, while not negative
  int stop_after = -1;
  // a beat waited on tready, so the output buffer may have stopped the vector path
  bit stalled = 0;
  int ready_percent = 50;
  int unsigned random_state = 1;
  // tready of every cycle, with where each run from a reset starts, for the model's check
  bit ready_log[$];
  int ready_segment[$];
  bit in_reset = 1;
  // tready keeps its pattern while rst_n is low, as a neighbour with a reset of its own would
  bit ready_in_reset = 0;

  function automatic int unsigned next_random(input int unsigned state);
    int unsigned x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  // Must be called before reset is released
  task automatic set_ready(input bit random_mode, input int percent, input int unsigned seed);
    random_ready  = random_mode;
    ready_percent = percent;
    random_state  = next_random(seed * 32'd2654435761 + SEED_SALT) | 32'd1;
  endtask

  // tready is held low in reset, unless ready_in_reset is set, and once stop_after beats were
  // taken
  function automatic bit ready_held_low();
    return (!rst_n && !ready_in_reset) || (stop_after >= 0 && beat_data.size() >= stop_after);
  endfunction

  // tready that the sink will drive after the current clock edge, so the testbench can choose a
  // cycle by it before it is driven
  function automatic bit next_ready();
    if (ready_held_low()) return 1'b0;
    if (random_ready) return int'(random_state % 100) < ready_percent;
    return 1'b1;
  endfunction

  // Monitor and ready pattern. Inputs are sampled at the clock edge and tready changes a short
  // skew after it, so no nonblocking assignment is needed.
  initial begin
    automatic bit waiting = 0;
    automatic logic [63:0] first_valid = '0;
    tready = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        waiting  = 0;
        stalled  = 0;
        in_reset = 1;
      end else begin
        if (in_reset) ready_segment.push_back(ready_log.size());
        in_reset = 0;
        if (cycle != 64'(ready_log.size() - ready_segment[$]))
          $error("%m: tready log out of step in cycle %0d", cycle);
        ready_log.push_back(tready);
        if (tvalid && !waiting) begin
          first_valid = cycle;
          waiting = 1;
        end
        if (tvalid && !tready) begin
          stall_cycle.push_back(cycle);
          stalled = 1;
        end
        if (tvalid && tready) begin
          beat_data.push_back(tdata);
          beat_user.push_back(tuser);
          beat_last.push_back(tlast);
          present_cycle.push_back(first_valid);
          handshake_cycle.push_back(cycle);
          waiting = 0;
        end
      end

      #100ps;
      tready = next_ready();
      if (random_ready && !ready_held_low()) random_state = next_random(random_state);
    end
  end

  function automatic int received();
    return beat_data.size();
  endfunction

  // Protocol
  logic valid_unknown;

  assign valid_unknown = $isunknown(tvalid);

  property hold_until_taken;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty

  property stable_until_taken;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        {tdata, tuser, tlast}
    );
  endproperty

  property valid_known;
    @(posedge clk) disable iff (!rst_n) !valid_unknown;
  endproperty

  assert_hold :
  assert property (hold_until_taken)
  else $error("%m: tvalid withdrawn before the handshake in cycle %0d", cycle);

  assert_stable :
  assert property (stable_until_taken)
  else $error("%m: beat changed before the handshake in cycle %0d", cycle);

  assert_known :
  assert property (valid_known)
  else $error("%m: tvalid unknown in cycle %0d", cycle);

endmodule

// AXI4-Stream sink for m_axis_bits with random tready and packet checks
module lsd_ldpc_axis_sink #(
    parameter int DATA_W = 128,
    parameter int USER_W = 24,
    parameter int SEED_SALT = 3,
    // Longest packet of the stream, so a longer run without tlast is two packets merged
    parameter int MAX_BEATS = 13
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
  longint present_cycle[$];
  longint handshake_cycle[$];

  bit random_ready = 0;
  int ready_percent = 50;
  // tready stays low once this many beats were taken, while not negative
  int stop_after = -1;
  // tready keeps its pattern while rst_n is low, as a neighbour with a reset of its own would
  bit ready_in_reset = 0;
  int unsigned random_state = 1;

  // Beats of the open packet and when its current beat was first presented
  int packet_beats = 0;
  logic [3:0] packet_job = '0;
  bit waiting = 0;
  longint first_valid = 0;
  int protocol_errors = 0;

  function automatic int unsigned next_random(input int unsigned state);
    int unsigned x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  task automatic set_ready(input bit random_mode, input int percent, input int unsigned seed);
    random_ready  = random_mode;
    ready_percent = percent;
    random_state  = next_random(seed * 32'd2654435761 + SEED_SALT) | 32'd1;
  endtask

  function automatic void protocol_error(input string message);
    protocol_errors++;
    if (protocol_errors <= 10) $display("FAIL %m: %s in cycle %0d", message, cycle);
  endfunction

  // Monitor and ready pattern. Inputs are sampled at the clock edge and tready changes a short
  // skew after it. A reset ends the open packet, because the block drops it.
  initial begin
    tready = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        waiting = 0;
        packet_beats = 0;
      end else begin
        if (tvalid && !waiting) begin
          first_valid = longint'(cycle);
          waiting = 1;
        end
        if (tvalid && tready) begin
          beat_data.push_back(tdata);
          beat_user.push_back(tuser);
          beat_last.push_back(tlast);
          present_cycle.push_back(first_valid);
          handshake_cycle.push_back(longint'(cycle));
          waiting = 0;
          check_packet();
        end
      end

      #100ps;
      if (!rst_n && !ready_in_reset) tready = 1'b0;
      else if (stop_after >= 0 && beat_data.size() >= stop_after) tready = 1'b0;
      else if (random_ready) begin
        tready = int'(random_state % 100) < ready_percent;
        random_state = next_random(random_state);
      end else tready = 1'b1;
    end
  end

  // Packet framing of the interface document: full beats up to the last, one job per packet,
  // status only on the last beat, and a marker alone in its packet
  function automatic void check_packet();
    logic [7:0] valid_bits = tuser[11:4];
    if (packet_beats == 0) packet_job = tuser[3:0];
    else if (tuser[3:0] != packet_job) protocol_error("job index changed inside a packet");
    packet_beats++;
    if (tuser[23:21] != 0) protocol_error("reserved tuser bits set");
    if (!tlast) begin
      if (valid_bits != 8'd128)
        protocol_error($sformatf("%0d valid bits before tlast", valid_bits));
      if (tuser[20:12] != 0) protocol_error("status fields set before the last beat");
    end else begin
      if (valid_bits == 0 && (packet_beats != 1 || tdata != 0 || tuser[16:12] != 0))
        protocol_error("marker with data, status or more than one beat");
      if (valid_bits > 128) protocol_error($sformatf("%0d valid bits", valid_bits));
      if (valid_bits != 0 && valid_bits < 128 && (tdata >> valid_bits) != 0)
        protocol_error("bits above the valid ones are not zero");
      if (valid_bits != 0 && tuser[16:13] == 0) protocol_error("codeword with zero iterations");
      packet_beats = 0;
    end
    if (packet_beats > MAX_BEATS) protocol_error("packet longer than the longest codeword");
  endfunction

  function automatic int received();
    return beat_data.size();
  endfunction

  // Handshake rules
  logic unknown_valid;
  logic stalled;
  logic [DATA_W+USER_W:0] payload;

  assign unknown_valid = $isunknown(tvalid);
  assign stalled = tvalid && !tready;
  assign payload = {tdata, tuser, tlast};

  property hold_until_taken;
    @(posedge clk) disable iff (!rst_n) stalled |=> tvalid;
  endproperty

  property stable_until_taken;
    @(posedge clk) disable iff (!rst_n) stalled |=> $stable(
        payload
    );
  endproperty

  property valid_known;
    @(posedge clk) disable iff (!rst_n) !unknown_valid;
  endproperty

  property payload_known;
    @(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        payload
    );
  endproperty

  assert_hold :
  assert property (hold_until_taken)
  else $error("%m: tvalid withdrawn before the handshake in cycle %0d", cycle);

  assert_stable :
  assert property (stable_until_taken)
  else $error("%m: beat changed before the handshake in cycle %0d", cycle);

  assert_valid_known :
  assert property (valid_known)
  else $error("%m: tvalid unknown in cycle %0d", cycle);

  assert_payload_known :
  assert property (payload_known)
  else $error("%m: unknown tdata, tuser or tlast in cycle %0d", cycle);

endmodule

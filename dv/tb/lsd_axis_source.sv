// AXI4-Stream source that replays beats from a text file
module lsd_axis_source #(
    parameter int DATA_W = 128,
    parameter int USER_W = 10,
    parameter int SEED_SALT = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      63:0] cycle,
    output logic              tvalid,
    input  logic              tready,
    output logic [DATA_W-1:0] tdata,
    output logic [USER_W-1:0] tuser,
    output logic              tlast
);

  localparam int DataDigits = (DATA_W + 3) / 4;
  localparam int UserDigits = (USER_W + 3) / 4;

  // Loaded beats
  logic [DATA_W-1:0] beat_data[$];
  logic [USER_W-1:0] beat_user[$];
  logic beat_last[$];

  // Per-beat record, filled while sending
  logic [63:0] present_cycle[$];
  logic [63:0] handshake_cycle[$];
  // Presentation cycle of a beat dropped by a reset or an abort, by its handshake index
  logic [63:0] abandoned[int];

  int gap_percent = 0;
  int unsigned random_state = 1;

  initial begin
    tvalid = 1'b0;
    tdata  = 'x;
    tuser  = 'x;
    tlast  = 1'bx;
  end

  // Helpers
  function automatic bit is_hex(input string text);
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 0;
    end
    return 1;
  endfunction

  function automatic bit read_line(input int fd, output string line);
    return $fgets(line, fd) != 0;
  endfunction

  function automatic void split(input string line, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == " " || c == "\t" || c == "\n" || c == 8'h0D) begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  // The generator is xorshift32, so a seed gives the same gaps in every simulator
  function automatic int unsigned next_random(input int unsigned state);
    int unsigned x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  task automatic set_gaps(input int percent, input int unsigned seed);
    gap_percent  = percent;
    random_state = next_random(seed * 32'd2654435761 + SEED_SALT) | 32'd1;
  endtask

  // Reads lines of "<tdata hex> <tuser hex> <tlast>" and fails on anything else
  task automatic load(input string path);
    int fd;
    int line_number = 0;
    string line;
    string tokens[$];
    logic [DATA_W+3:0] data;
    logic [USER_W+3:0] user;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%m: cannot open %s", path);
    forever begin
      bit well_formed;
      if (!read_line(fd, line)) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      well_formed = tokens.size() == 3 && (tokens[2] == "0" || tokens[2] == "1");
      well_formed &= tokens[0].len() == DataDigits && is_hex(tokens[0]);
      well_formed &= tokens[1].len() == UserDigits && is_hex(tokens[1]);
      if (!well_formed) $fatal(1, "%m: %s line %0d cannot be parsed: %s", path, line_number, line);
      void'($sscanf(tokens[0], "%h", data));
      void'($sscanf(tokens[1], "%h", user));
      if ((data >> DATA_W) != 0 || (user >> USER_W) != 0)
        $fatal(1, "%m: %s line %0d has a field wider than the port", path, line_number);
      beat_data.push_back(data[DATA_W-1:0]);
      beat_user.push_back(user[USER_W-1:0]);
      beat_last.push_back(tokens[2] == "1");
    end
    $fclose(fd);
  endtask

  // Flow control from the testbench
  bit abort_request = 0;
  bit aborted = 0;
  bit presenting = 0;
  // A run started in reset offers its first beat at once instead of as the reset is released.
  // That beat is recorded as presented in cycle 0, the first cycle it can be seen in.
  bit offer_in_reset = 0;

  // Presents a beat at once and leaves it presented, with no handshake awaited. A later
  // send_range called in reset with offer_in_reset takes it over.
  task automatic offer(input int index);
    tvalid = 1'b1;
    tdata = beat_data[index];
    tuser = beat_user[index];
    tlast = beat_last[index];
    presenting = 1;
  endtask

  task automatic drop();
    tvalid = 1'b0;
    tdata = 'x;
    tuser = 'x;
    tlast = 1'bx;
    presenting = 0;
  endtask

  // Presents beats first to first + count - 1 in order and returns after the last handshake.
  // Outputs change a short skew after the clock edge with blocking assignments, because the
  // simulator can drop the second of two nonblocking assignments that one suspended process makes
  // in a time step. Called in reset, the first beat is presented as the reset is released, so it
  // is offered in cycle 0, or with offer_in_reset in reset. A reset or an abort request ends the
  // run.
  task automatic send_range(input int first, input int count);
    int index = first;
    bit in_reset = !rst_n && offer_in_reset;
    abort_request = 0;
    aborted = 0;
    if (in_reset) begin
      tvalid = 1'b1;
      tdata = beat_data[index];
      tuser = beat_user[index];
      tlast = beat_last[index];
      presenting = 1;
      @(posedge rst_n);
    end else if (!rst_n) begin
      @(posedge rst_n);
    end else begin
      @(posedge clk);
      #100ps;
    end
    while (index < first + count) begin
      if (in_reset) begin
        // The beat offered in reset stays offered, with no gap before it
        in_reset = 0;
      end else if (gap_percent > 0 && int'(random_state % 100) < gap_percent) begin
        random_state = next_random(random_state);
        tvalid = 1'b0;
        @(posedge clk or negedge rst_n);
        if (!rst_n) break;
        #100ps;
        continue;
      end
      random_state = next_random(random_state);

      tvalid = 1'b1;
      tdata = beat_data[index];
      tuser = beat_user[index];
      tlast = beat_last[index];
      presenting = 1;
      @(posedge clk or negedge rst_n);
      if (!rst_n) break;
      present_cycle.push_back(cycle);
      while (!tready) begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) break;
      end
      if (!rst_n) break;
      handshake_cycle.push_back(cycle);
      presenting = 0;
      index++;
      #100ps;
      if (abort_request) break;
    end
    aborted = index < first + count;
    if (present_cycle.size() > handshake_cycle.size()) begin
      abandoned[handshake_cycle.size()] = present_cycle[present_cycle.size()-1];
      void'(present_cycle.pop_back());
    end
    drop();
  endtask

  task automatic send();
    send_range(0, beat_data.size());
  endtask

  // Cycles the current beat has waited for its handshake
  function automatic longint stalled_cycles();
    if (!presenting || present_cycle.size() <= handshake_cycle.size()) return 0;
    return longint'(cycle) - longint'(present_cycle[present_cycle.size()-1]);
  endfunction

  function automatic int beats();
    return beat_data.size();
  endfunction

  function automatic int accepted();
    return handshake_cycle.size();
  endfunction

endmodule

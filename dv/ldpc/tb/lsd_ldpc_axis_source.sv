// AXI4-Stream source for s_axis_llr, replaying beats from case files
module lsd_ldpc_axis_source #(
    parameter int DATA_W = 256,
    parameter int USER_W = 5,
    parameter int SEED_SALT = 1,
    parameter int SIDE_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      63:0] cycle,
    output logic              tvalid,
    input  logic              tready,
    output logic [DATA_W-1:0] tdata,
    output logic [USER_W-1:0] tuser,
    output logic              tlast,
    // Testbench information about the presented beat, not part of the stream
    output logic [SIDE_W-1:0] tside
);

  localparam int DataDigits = (DATA_W + 3) / 4;
  localparam int UserDigits = (USER_W + 3) / 4;

  // Loaded beats, every file appended
  logic [DATA_W-1:0] beat_data[$];
  logic [USER_W-1:0] beat_user[$];
  logic beat_last[$];
  logic [SIDE_W-1:0] beat_side[$];

  // Cycles of each beat presented, by handshake order
  longint present_cycle[$];
  longint handshake_cycle[$];

  int gap_percent = 0;
  // At most one beat is offered every pace cycles when pace is above zero
  int pace = 0;
  int unsigned random_state = 1;

  bit abort_request = 0;
  bit busy = 0;

  // Where a run started in reset offers its first beat: after the first clock edge that follows
  // the rise of rst_n (OfferCycle1), as rst_n rises (OfferCycle0) or at once (OfferInReset). A
  // beat offered in reset records cycle -1 as its presentation.
  localparam int OfferCycle1 = 0;
  localparam int OfferCycle0 = 1;
  localparam int OfferInReset = 2;
  int reset_offer = OfferCycle1;

  initial begin
    tvalid = 1'b0;
    tdata  = 'x;
    tuser  = 'x;
    tlast  = 1'bx;
    tside  = '0;
  end

  // xorshift32, so a seed gives the same gaps in every simulator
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

  // atohex stops at 32 bits, so wide words are read 8 digits at a time
  function automatic logic [DATA_W-1:0] hex_value(input string text);
    logic [DATA_W-1:0] value = '0;
    for (int i = 0; i < text.len(); i += 8) begin
      string part = text.substr(i, (i + 7 < text.len()) ? i + 7 : text.len() - 1);
      logic [31:0] word = 32'(part.atohex());
      value = (value << (4 * part.len())) | DATA_W'(word);
    end
    return value;
  endfunction

  // Lines of "<tdata> <tuser> <tlast>", hexadecimal
  task automatic load(input string path);
    int fd;
    int line_number = 0;
    int fields;
    logic [3:0] last;
    string data_text;
    string user_text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%m: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s %s %h\n", data_text, user_text, last);
      if (fields <= 0) break;
      line_number++;
      if (fields != 3 || data_text.len() != DataDigits || user_text.len() != UserDigits || last > 1)
        $fatal(1, "%m: %s line %0d cannot be parsed", path, line_number);
      beat_data.push_back(hex_value(data_text));
      beat_user.push_back(USER_W'(user_text.atohex()));
      beat_last.push_back(last[0]);
      beat_side.push_back('0);
    end
    $fclose(fd);
  endtask

  // Presents a beat at once and leaves it presented, with no handshake awaited. A later
  // send_range called in reset with OfferInReset takes it over.
  task automatic offer(input int index);
    tvalid = 1'b1;
    tdata  = beat_data[index];
    tuser  = beat_user[index];
    tlast  = beat_last[index];
    tside  = beat_side[index];
  endtask

  task automatic drop();
    tvalid = 1'b0;
    tdata  = 'x;
    tuser  = 'x;
    tlast  = 1'bx;
    tside  = '0;
  endtask

  // Presents beats first to first + count - 1 and returns after the last handshake, or at a
  // reset or an abort. Outputs change a short skew after the clock edge. Called in reset, the
  // first beat is offered as reset_offer says.
  task automatic send_range(input int first, input int count);
    int index = first;
    longint start;
    bit in_reset = !rst_n && reset_offer == OfferInReset;
    busy = 1;
    abort_request = 0;
    if (!rst_n && reset_offer == OfferCycle0) begin
      @(posedge rst_n);
    end else if (!in_reset) begin
      if (!rst_n) @(posedge rst_n);
      @(posedge clk);
      #100ps;
    end
    start = longint'(cycle);
    while (index < first + count && !abort_request) begin
      if (in_reset) begin
        // The first beat is offered in reset and stays offered across the release
        tvalid = 1'b1;
        tdata  = beat_data[index];
        tuser  = beat_user[index];
        tlast  = beat_last[index];
        tside  = beat_side[index];
        present_cycle.push_back(-1);
        in_reset = 0;
        @(posedge rst_n);
        @(posedge clk);
        while (rst_n && !tready) @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          void'(present_cycle.pop_back());
          break;
        end
        handshake_cycle.push_back(longint'(cycle));
        index++;
        #100ps;
        continue;
      end
      if ((gap_percent > 0 && int'(random_state % 100) < gap_percent)
          || (pace > 0 && longint'(cycle) < start + longint'(pace) * longint'(index) - longint'(pace) * longint'(first))) begin
        if (gap_percent > 0) random_state = next_random(random_state);
        drop();
        @(posedge clk or negedge rst_n);
        if (!rst_n) break;
        #100ps;
        continue;
      end
      if (gap_percent > 0) random_state = next_random(random_state);

      tvalid = 1'b1;
      tdata  = beat_data[index];
      tuser  = beat_user[index];
      tlast  = beat_last[index];
      tside  = beat_side[index];
      present_cycle.push_back(longint'(cycle));
      @(posedge clk or negedge rst_n);
      while (rst_n && !tready) @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        void'(present_cycle.pop_back());
        break;
      end
      handshake_cycle.push_back(longint'(cycle));
      index++;
      #100ps;
    end
    drop();
    busy = 0;
  endtask

  function automatic int beats();
    return beat_data.size();
  endfunction

  function automatic int accepted();
    return handshake_cycle.size();
  endfunction

endmodule

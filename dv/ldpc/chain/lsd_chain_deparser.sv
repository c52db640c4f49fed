// Testbench stream deparser between the detector's LLR output and the decoder's LLR input
module lsd_chain_deparser #(
    parameter int SEED_SALT = 5,
    // tready to the detector drops while this many decoder beats wait
    parameter int QUEUE_LIMIT = 128
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] cycle,
    input  logic         llr_tvalid,
    output logic         llr_tready,
    input  logic [255:0] llr_tdata,
    input  logic [ 10:0] llr_tuser,
    input  logic         llr_tlast,
    output logic         out_tvalid,
    input  logic         out_tready,
    output logic [255:0] out_tdata,
    output logic [  4:0] out_tuser,
    output logic         out_tlast
);

  localparam int Lanes = 32;

  typedef struct {
    int job;
    int nt;
    int width;
    int vectors;
    int codewords;
    int first_count;
  } setting_t;

  // Job settings, as software would give them
  setting_t settings[$];
  int counts[$];

  // Detector beats taken, and decoder beats handed over, for the testbench to check
  logic [255:0] taken_data[$];
  logic [10:0] taken_user[$];
  logic taken_last[$];
  logic [63:0] taken_cycle[$];
  logic [255:0] sent_data[$];
  logic [4:0] sent_user[$];
  logic sent_last[$];

  // Beats waiting for the decoder
  logic [255:0] queue_data[$];
  logic [4:0] queue_user[$];
  logic queue_last[$];

  // Deparsing state
  logic signed [7:0] pending[$];
  int job_number = 0;
  int vector_number = 0;
  int codeword_number = 0;
  int framing_errors = 0;
  int stall_cycles = 0;

  // Flow control
  bit random_ready = 0;
  int ready_percent = 100;
  int gap_percent = 0;
  int unsigned ready_state = 1;
  int unsigned gap_state = 1;
  bit handed_over;

  function automatic int unsigned next_random(input int unsigned state);
    int unsigned x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  task automatic set_flow(input bit random_mode, input int percent, input int gaps,
                          input int unsigned seed);
    random_ready = random_mode;
    ready_percent = percent;
    gap_percent = gaps;
    ready_state = next_random(seed * 32'd2654435761 + SEED_SALT) | 32'd1;
    gap_state = next_random(seed * 32'd2246822519 + SEED_SALT) | 32'd1;
  endtask

  function automatic void framing_error(input string message);
    framing_errors++;
    if (framing_errors <= 10) $display("FAIL %m: %s in cycle %0d", message, cycle);
  endfunction

  // Settings file: "J <decoder job> <Nt> <bits per dimension> <vectors> <codewords>" per job,
  // then "C <LLRs>" per codeword
  task automatic load(input string path);
    int fd;
    int line_number = 0;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%m: cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      setting_t setting;
      int count;
      line_number++;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "J %d %d %d %d %d", setting.job, setting.nt, setting.width, setting.vectors,
                  setting.codewords) == 5) begin
        if (setting.job < 0 || setting.job > 15 || setting.nt < 1 || setting.nt > 4
            || setting.width < 1 || setting.width > 4 || setting.vectors < 1
            || setting.codewords < 1)
          $fatal(1, "%m: %s line %0d is out of range: %s", path, line_number, line);
        setting.first_count = counts.size();
        settings.push_back(setting);
      end else if ($sscanf(line, "C %d", count) == 1 && count > 0) begin
        counts.push_back(count);
      end else begin
        $fatal(1, "%m: %s line %0d cannot be parsed: %s", path, line_number, line);
      end
    end
    $fclose(fd);
    foreach (settings[j])
      if (settings[j].first_count + settings[j].codewords
          != (j + 1 < settings.size() ? settings[j+1].first_count : counts.size()))
        $fatal(1, "%m: %s gives job %0d a wrong number of codewords", path, j);
  endtask

  // One codeword in 32-lane beats, first flag on the job's first beat and tlast on its last
  function automatic void emit_codeword(input setting_t setting);
    int count = counts[setting.first_count+codeword_number];
    int beats = (count + Lanes - 1) / Lanes;
    for (int beat = 0; beat < beats; beat++) begin
      logic [255:0] data = '0;
      for (int lane = 0; lane < Lanes && beat * Lanes + lane < count; lane++)
        data[8*lane+:8] = pending[beat*Lanes+lane];
      queue_data.push_back(data);
      queue_user.push_back({codeword_number == 0 && beat == 0, 4'(setting.job)});
      queue_last.push_back(codeword_number == setting.codewords - 1 && beat == beats - 1);
    end
    for (int i = 0; i < count; i++) void'(pending.pop_front());
    codeword_number++;
  endfunction

  // The bits of a vector go to the streams in blocks of one dimension, stream by stream, first
  // the I dimensions and then the Q dimensions. Lane 8t + q of stream t holds bit q of its I
  // label and lane 8t + B + q bit q of its Q label, MSB first.
  function automatic void take_vector(input logic [255:0] data, input logic last);
    setting_t setting;
    if (job_number >= settings.size()) begin
      framing_error("detector beat after the last job");
      return;
    end
    setting = settings[job_number];
    for (int block = 0; block < 2 * setting.nt; block++) begin
      int stream = block % setting.nt;
      int half = block / setting.nt;
      for (int bit_number = 0; bit_number < setting.width; bit_number++)
        pending.push_back(data[8*(8*stream+half*setting.width+bit_number)+:8]);
    end
    while (codeword_number < setting.codewords
           && pending.size() >= counts[setting.first_count+codeword_number])
      emit_codeword(setting);
    vector_number++;

    // Job end, where the fill bits of the last vector are dropped
    if (vector_number == setting.vectors) begin
      if (!last) framing_error($sformatf("job %0d ends without tlast", job_number));
      if (codeword_number != setting.codewords)
        framing_error($sformatf("job %0d ends with %0d of %0d codewords", job_number,
                                codeword_number, setting.codewords));
      pending.delete();
      job_number++;
      vector_number = 0;
      codeword_number = 0;
    end else if (last) begin
      framing_error($sformatf("tlast on vector %0d of job %0d", vector_number - 1, job_number));
    end
  endfunction

  // Both sides sample at the clock edge and change a short skew after it, never at the edge,
  // where the design could see the new value
  initial begin
    llr_tready = 1'b0;
    out_tvalid = 1'b0;
    out_tdata  = '0;
    out_tuser  = '0;
    out_tlast  = 1'b0;
    forever begin
      handed_over = 0;
      @(posedge clk);
      if (rst_n) begin
        if (llr_tvalid && !llr_tready) stall_cycles++;
        if (llr_tvalid && llr_tready) begin
          taken_data.push_back(llr_tdata);
          taken_user.push_back(llr_tuser);
          taken_last.push_back(llr_tlast);
          taken_cycle.push_back(cycle);
          take_vector(llr_tdata, llr_tlast);
        end
        if (out_tvalid && out_tready) begin
          sent_data.push_back(out_tdata);
          sent_user.push_back(out_tuser);
          sent_last.push_back(out_tlast);
          void'(queue_data.pop_front());
          void'(queue_user.pop_front());
          void'(queue_last.pop_front());
          handed_over = 1;
        end
      end

      #100ps;
      if (!rst_n) begin
        llr_tready = 1'b0;
        out_tvalid = 1'b0;
      end else begin
        llr_tready = queue_data.size() < QUEUE_LIMIT;
        if (random_ready) llr_tready &= int'(ready_state % 100) < ready_percent;
        ready_state = next_random(ready_state);

        // A presented beat stays until it is taken
        if (handed_over) out_tvalid = 1'b0;
        if (!out_tvalid && queue_data.size() != 0) begin
          if (gap_percent == 0 || int'(gap_state % 100) >= gap_percent) begin
            out_tvalid = 1'b1;
            out_tdata  = queue_data[0];
            out_tuser  = queue_user[0];
            out_tlast  = queue_last[0];
          end
          gap_state = next_random(gap_state);
        end
      end
    end
  end

endmodule

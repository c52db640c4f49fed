// Rotation unit against the bit-true model, with random freezes, gaps and a flush
module tb_rotate;
  import lsd_pkg::*;

  localparam int MAX_CASES = 4096;
  localparam int FLUSH_CYCLES = 3;

  logic clk;
  logic rst_n;
  logic advance;
  logic flush;

  logic rot_in_valid;
  logic [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] rot_in_qh;
  logic [NUM_R-1:0][R_W-1:0] rot_in_r;
  lsd_iq_t [MAX_NR-1:0] rot_in_y;
  logic [2:0] rot_in_nt;
  logic [2:0] rot_in_nr;
  lsd_mod_e rot_in_modulation;
  logic [3:0] rot_in_k;
  logic rot_out_valid;
  lsd_ctx_t rot_out_ctx;

  lsd_rotate dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          ({ROTATE_LEAVES{advance}}),
      .flush            (flush),
      .rot_in_valid     (rot_in_valid),
      .rot_in_qh        (rot_in_qh),
      .rot_in_r         (rot_in_r),
      .rot_in_y         (rot_in_y),
      .rot_in_nt        (rot_in_nt),
      .rot_in_nr        (rot_in_nr),
      .rot_in_modulation(rot_in_modulation),
      .rot_in_k         (rot_in_k),
      .rot_out_valid    (rot_out_valid),
      .rot_out_ctx      (rot_out_ctx)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cases
  int num_cases;
  logic [2:0] case_nt[MAX_CASES];
  logic [2:0] case_nr[MAX_CASES];
  logic [1:0] case_modulation[MAX_CASES];
  logic [3:0] case_k[MAX_CASES];
  logic [NUM_QH*28-1:0] case_qh[MAX_CASES];
  logic [NUM_R*R_W-1:0] case_r[MAX_CASES];
  logic [MAX_NR*24-1:0] case_y[MAX_CASES];
  logic [MAX_LEVELS*Z_W-1:0] case_z[MAX_CASES];

  task automatic load_cases(input string dir);
    int stimulus_file;
    int expected_file;
    int fields;
    stimulus_file = $fopen({dir, "/stimulus.txt"}, "r");
    expected_file = $fopen({dir, "/expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0)
      $fatal(1, "cannot open the case files in %s", dir);
    num_cases = 0;
    while (num_cases < MAX_CASES) begin
      fields = $fscanf(
          stimulus_file,
          "%h %h %h %h %h %h %h\n",
          case_nt[num_cases],
          case_nr[num_cases],
          case_modulation[num_cases],
          case_k[num_cases],
          case_qh[num_cases],
          case_r[num_cases],
          case_y[num_cases]
      );
      if (fields != 7) break;
      fields = $fscanf(expected_file, "%h\n", case_z[num_cases]);
      if (fields != 1) $fatal(1, "expected file shorter than the stimulus");
      num_cases++;
    end
    $fclose(stimulus_file);
    $fclose(expected_file);
    if (num_cases == 0) $fatal(1, "no cases read");
  endtask

  // Scoreboard
  typedef struct {
    longint due;
    int index;
  } pending_t;

  pending_t pending[$];
  longint advance_count;
  longint earliest;
  int next_case;
  int checked;
  int dropped;
  int errors;
  int flush_left;
  int flush_at;
  int cycle;
  int mode;

  function automatic logic random_advance(input int mode_select);
    case (mode_select)
      0: return 1'b1;
      1: return ($urandom_range(99) < 50);
      2: return ($urandom_range(99) < 90);
      default: return ($urandom_range(99) < 20);
    endcase
  endfunction

  task automatic check_output(input longint index);
    logic expected_valid;
    int   number;
    expected_valid = (pending.size() != 0) && (pending[0].due == index);
    if (rot_out_valid !== expected_valid) begin
      errors++;
      $display("ERROR advance cycle %0d: valid %b, expected %b", index, rot_out_valid,
               expected_valid);
    end
    if (!expected_valid) return;
    number = pending[0].index;
    void'(pending.pop_front());
    checked++;
    if (rot_out_ctx.z !== case_z[number] || rot_out_ctx.r !== case_r[number] ||
        rot_out_ctx.nt !== case_nt[number] || rot_out_ctx.modulation !== case_modulation[number] ||
        rot_out_ctx.k !== case_k[number]) begin
      errors++;
      $display("ERROR case %0d: z %h, expected %h", number, rot_out_ctx.z, case_z[number]);
    end
  endtask

  task automatic drive_next_case();
    rot_in_valid <= 1'b1;
    rot_in_qh <= case_qh[next_case];
    rot_in_r <= case_r[next_case];
    rot_in_y <= case_y[next_case];
    rot_in_nt <= case_nt[next_case];
    rot_in_nr <= case_nr[next_case];
    rot_in_modulation <= lsd_mod_e'(case_modulation[next_case]);
    rot_in_k <= case_k[next_case];
  endtask

  initial begin
    string dir;
    int seed;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_cases(dir);
    advance = 1'b1;
    flush = 1'b0;
    rot_in_valid = 1'b0;
    advance_count = 0;
    earliest = 0;
    next_case = 0;
    checked = 0;
    dropped = 0;
    errors = 0;
    flush_left = 0;
    flush_at = num_cases / 2;
    cycle = 0;
    mode = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      if (flush) begin
        // A flush drops every vector in flight and the one offered
        dropped += pending.size() + (rot_in_valid ? 1 : 0);
        pending.delete();
        if (rot_in_valid) next_case++;
        rot_in_valid <= 1'b0;
        flush_left--;
        if (flush_left == 0) flush <= 1'b0;
        if (advance) advance_count++;
        earliest = advance_count;
      end else begin
        if (advance) begin
          check_output(advance_count);
          if (rot_in_valid) begin
            pending.push_back('{due: advance_count + 1 + longint'(rot_in_nt), index: next_case});
            next_case++;
            earliest = advance_count + longint'(rot_in_nt) +
                (($urandom_range(3) == 0) ? longint'($urandom_range(4)) : 0);
          end
          advance_count++;
        end
        if (flush_at >= 0 && next_case >= flush_at && !(advance && rot_in_valid) && flush_left == 0 &&
            pending.size() != 0) begin
          flush <= 1'b1;
          flush_left = FLUSH_CYCLES;
          flush_at   = -1;
        end else if (!(rot_in_valid && !advance)) begin
          if (next_case < num_cases && advance_count >= earliest) begin
            drive_next_case();
          end else begin
            rot_in_valid <= 1'b0;
          end
        end
      end

      if (cycle % 200 == 0) mode = $urandom_range(3);
      advance <= random_advance(mode);

      if (next_case >= num_cases && pending.size() == 0 && !flush) begin
        $display("rotation: %0d contexts checked, %0d dropped by the flush, %0d errors", checked,
                 dropped, errors);
        if (errors != 0 || checked + dropped != num_cases || dropped == 0) begin
          $display("FAIL");
          $fatal(1);
        end
        $display("PASS");
        $finish;
      end
      if (cycle > 200 * num_cases + 1000) $fatal(1, "time-out");
    end
  end

endmodule

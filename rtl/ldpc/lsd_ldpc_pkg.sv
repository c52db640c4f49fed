// Shared types, widths and schedule constants of the LDPC decoder
package lsd_ldpc_pkg;

  // Codes
  localparam int unsigned NUM_CODES = 12;
  localparam int unsigned BLOCK_COLUMNS = 24;
  localparam int unsigned COLUMN_W = 5;
  localparam int unsigned MAX_LAYERS = 12;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned MAX_WEIGHT = 22;
  localparam int unsigned POSITION_W = 5;
  localparam int unsigned MAX_EDGES = 88;
  localparam int unsigned EDGE_W = 7;
  localparam int unsigned Z_MAX = 81;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned N_MAX = 1944;
  localparam int unsigned K_MAX = 1620;
  localparam int unsigned BIT_INDEX_W = 11;

  // Arithmetic
  localparam int unsigned LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int unsigned APP_W = 10;
  localparam int APP_MAX = 511;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned MAG_MAX = 255;
  localparam int unsigned MSG_W = 8;

  // Iterations
  localparam int unsigned ITER_W = 4;
  localparam int unsigned ITER_LIMIT_RESET = 8;

  // Core schedule, in cycles
  localparam int unsigned SLOTS_PER_CORE = 2;
  localparam int unsigned STATE_SETS = 3;
  localparam int unsigned SET_W = 2;
  localparam int unsigned READ_TO_WRITE = 5;
  localparam int unsigned WRITE_TO_READ = 5;
  localparam int unsigned WRITE_TO_RESULT = 7;
  localparam int unsigned WRITE_TO_DONE = 8;

  // Streams and registers
  localparam int unsigned IN_LANES = 32;
  localparam int unsigned IN_DATA_W = IN_LANES * LLR_W;
  localparam int unsigned OUT_DATA_W = 128;
  localparam int unsigned OUT_COUNT_W = 8;
  localparam int unsigned NUM_JOBS = 16;
  localparam int unsigned JOB_W = 4;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [1:0] {
    LENGTH_648      = 2'd0,
    LENGTH_1296     = 2'd1,
    LENGTH_1944     = 2'd2,
    LENGTH_RESERVED = 2'd3
  } length_e;

  typedef enum logic [1:0] {
    RATE_1_2 = 2'd0,
    RATE_2_3 = 2'd1,
    RATE_3_4 = 2'd2,
    RATE_5_6 = 2'd3
  } rate_e;

  // Code index = 4 * length + rate
  typedef struct packed {
    length_e length;
    rate_e   rate;
  } code_t;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef llr_t [Z_MAX-1:0] llr_row_t;
  typedef app_t [Z_MAX-1:0] app_row_t;
  typedef logic [Z_MAX-1:0] bit_row_t;

  // Decoding settings of one codeword
  typedef struct packed {
    code_t             code;
    logic [ITER_W-1:0] limit;
    logic              early_stop;
  } decode_cfg_t;

  // Result of one codeword
  typedef struct packed {
    logic              criterion;
    logic [ITER_W-1:0] iterations;
  } decode_status_t;

  // One read of the sequencer
  typedef struct packed {
    logic                  slot;
    code_t                 code;
    logic [LAYER_W-1:0]    layer;
    logic [POSITION_W-1:0] position;
    logic [EDGE_W-1:0]     edge_index;
    logic [COLUMN_W-1:0]   column;
    logic [SHIFT_W-1:0]    shift;
    logic [SET_W-1:0]      set;
    logic                  first;
    logic                  last;
    logic                  iteration_last;
    logic                  first_iteration;
  } read_issue_t;

  // One write of the sequencer
  typedef struct packed {
    logic                  slot;
    code_t                 code;
    logic [POSITION_W-1:0] position;
    logic [COLUMN_W-1:0]   column;
    logic [SHIFT_W-1:0]    shift;
    logic [SET_W-1:0]      set;
    logic                  last;
    logic                  iteration_last;
  } write_issue_t;

  // Result of one iteration, from the datapath
  typedef struct packed {
    logic slot;
    logic criterion;
  } iteration_result_t;

  // One entry of the job table, as software wrote it
  typedef struct packed {
    length_e            length;
    rate_e              rate;
    logic [ITER_W-1:0]  limit;
    logic               early_stop;
    logic [COUNT_W-1:0] codewords;
    logic [COUNT_W-1:0] shorten_base;
    logic [COUNT_W-1:0] shorten_extra;
    logic [COUNT_W-1:0] puncture_base;
    logic [COUNT_W-1:0] puncture_extra;
    logic [COUNT_W-1:0] repeat_base;
    logic [COUNT_W-1:0] repeat_extra;
  } job_entry_t;

  // What travels with each item from the input unit to the output unit
  typedef struct packed {
    logic [JOB_W-1:0]       job;
    code_t                  code;
    logic [BIT_INDEX_W-1:0] info_bits;
    logic                   marker;
    logic                   end_of_job;
    logic                   framing_error;
    logic                   config_error;
  } item_meta_t;

  // Input stream sideband
  typedef struct packed {
    logic             first;
    logic [JOB_W-1:0] job;
  } in_user_t;

  // Output stream sideband
  typedef struct packed {
    logic [2:0]             reserved;
    logic                   config_error;
    logic                   framing_error;
    logic                   flushed;
    logic                   end_of_job;
    logic [ITER_W-1:0]      iterations;
    logic                   criterion;
    logic [OUT_COUNT_W-1:0] valid_bits;
    logic [JOB_W-1:0]       job;
  } out_user_t;

  localparam int unsigned IN_USER_W = $bits(in_user_t);
  localparam int unsigned OUT_USER_W = $bits(out_user_t);

  // Rows of one hard decision read, from the read column upward
  localparam int unsigned BITS_READ_ROWS = 5;
  typedef bit_row_t [BITS_READ_ROWS-1:0] bit_rows_t;

  // Code dimensions
  function automatic int unsigned code_z(code_t code);
    case (code.length)
      LENGTH_648:  return 27;
      LENGTH_1296: return 54;
      default:     return 81;
    endcase
  endfunction

  function automatic int unsigned code_n(code_t code);
    return BLOCK_COLUMNS * code_z(code);
  endfunction

  function automatic int unsigned code_info_columns(code_t code);
    case (code.rate)
      RATE_1_2: return 12;
      RATE_2_3: return 16;
      RATE_3_4: return 18;
      default:  return 20;
    endcase
  endfunction

  function automatic int unsigned code_k(code_t code);
    return code_info_columns(code) * code_z(code);
  endfunction

  function automatic int unsigned code_layers(code_t code);
    return BLOCK_COLUMNS - code_info_columns(code);
  endfunction

  function automatic int unsigned code_index(code_t code);
    return 4 * int'(code.length) + int'(code.rate);
  endfunction

endpackage

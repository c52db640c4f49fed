// Shared types, widths and the timing formulas of the detector
package lsd_pkg;

  // Sizes
  localparam int unsigned MAX_NT = 4;
  localparam int unsigned MAX_NR = 4;
  localparam int unsigned MAX_LEVELS = 2 * MAX_NT;
  localparam int unsigned MAX_K = 12;
  localparam int unsigned MIN_K = 4;
  localparam int unsigned MAX_CHILDREN = 4;
  localparam int unsigned MAX_PAM = 16;
  localparam int unsigned NUM_CFG = 16;
  localparam int unsigned NUM_SLOTS_PER_CORE = 2;
  localparam int unsigned NUM_LLR = 32;
  localparam int unsigned LANES_PER_STREAM = 8;

  // Input formats (two's complement, value = integer / 2^FRAC)
  localparam int unsigned IQ_W = 12;
  localparam int unsigned IQ_FRAC = 8;
  localparam int unsigned NV_W = 16;
  localparam int unsigned NV_FRAC = 14;
  localparam int unsigned SUB_W = 10;
  localparam int unsigned CFG_IDX_W = 4;

  // Channel store formats
  localparam int unsigned QH_W = 14;
  localparam int unsigned QH_FRAC = 12;
  localparam int unsigned R_W = 16;
  localparam int unsigned SEARCH_FRAC = 11;
  localparam int unsigned INV_NV_W = 16;
  localparam int unsigned INV_NV_FRAC = 4;
  localparam int unsigned BETA_W = 24;
  localparam int unsigned PED_FRAC = 2 * SEARCH_FRAC;
  localparam int unsigned NUM_R = 16;
  localparam int unsigned NUM_QH = MAX_NT * MAX_NR;

  // Search formats
  localparam int unsigned Z_W = 17;
  localparam int unsigned B_W = 17;
  localparam int unsigned E_W = 18;
  localparam int unsigned PED_W = 38;
  localparam int unsigned IDX_W = 4;
  localparam int unsigned LABEL_W = MAX_LEVELS * IDX_W;
  localparam int unsigned SYM_W = 5;
  localparam int unsigned METRIC_W = PED_W + 1;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned CLIP_W = 7;

  // Stream widths
  localparam int unsigned AXIS_IN_W = 128;
  localparam int unsigned AXIS_OUT_W = 256;
  localparam int unsigned CHAN_USER_W = CFG_IDX_W + SUB_W;
  localparam int unsigned VEC_USER_W = SUB_W;
  localparam int unsigned LLR_USER_W = SUB_W + 1;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Fixed schedule offsets in advance cycles, see the timing chapter of the interface document
  localparam int unsigned T_ARRIVE = 6;  // acceptance to root enumerator start, plus Nt
  localparam int unsigned T_ROOT = 12;  // root enumerator start to earliest slot start
  localparam int unsigned T_COLLECT = 6;  // slot start (less phase wait) plus 2P to collection
  localparam int unsigned T_LLR_START = 4;  // collection to the first stream in the LLR unit
  localparam int unsigned T_LLR_OUT = 6;  // last stream in the LLR unit to the output beat
  localparam int unsigned LATENCY_BASE = T_ARRIVE + T_ROOT + T_COLLECT + T_LLR_START + T_LLR_OUT;
  localparam int unsigned LOOP_DEPTH = 6;
  localparam int unsigned LOOP_SLOT_CYCLES = 3;
  localparam int unsigned OUT_FIFO_DEPTH = 8;

  // Advance distribution. The output buffer decides ADVANCE_LEAD cycles ahead, and the tree
  // carries that decision through one register per unit and one per group of each unit.
  localparam int unsigned ADVANCE_LEAD = 2;
  localparam int unsigned ADVANCE_LIMIT = OUT_FIFO_DEPTH - ADVANCE_LEAD;
  localparam int unsigned CORE_LEAVES = 6;
  localparam int unsigned DISPATCH_LEAVES = 2;
  localparam int unsigned STORE_LEAVES = 1;
  localparam int unsigned ROTATE_LEAVES = 1;
  localparam int unsigned BACKEND_LEAVES = 2;
  localparam int unsigned OUTBUF_LEAVES = 1;

  // Leaf of each group
  localparam int unsigned CORE_LEAF_SLOTS = 0;
  localparam int unsigned CORE_LEAF_ROOT = 1;
  localparam int unsigned CORE_LEAF_METRIC = 2;
  localparam int unsigned CORE_LEAF_MERGE = 3;
  localparam int unsigned CORE_LEAF_LISTS = 4;
  localparam int unsigned CORE_LEAF_STORE = 5;
  localparam int unsigned DISPATCH_LEAF_ACCEPT = 0;
  localparam int unsigned DISPATCH_LEAF_QUEUE = 1;
  localparam int unsigned BACKEND_LEAF_TRACEBACK = 0;
  localparam int unsigned BACKEND_LEAF_LLR = 1;

  // QR unit
  localparam int unsigned QR_STEP_CYCLES = 16;
  localparam int unsigned A_W = 20;
  localparam int unsigned A_FRAC = 14;
  localparam int unsigned NORM_W = 32;
  localparam int unsigned NORM_FRAC = 16;
  localparam int unsigned Q_W = 18;
  localparam int unsigned Q_FRAC = 16;
  localparam int unsigned RSQRT_W = 17;
  localparam int unsigned RSQRT_FRAC = 15;
  localparam int unsigned RSQRT_SHIFT_W = 5;

  // Modulation codes
  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_QAM16  = 2'd1,
    MOD_QAM64  = 2'd2,
    MOD_QAM256 = 2'd3
  } lsd_mod_e;

  // Bank states
  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_LOADING = 2'd1,
    BANK_READY   = 2'd2,
    BANK_ACTIVE  = 2'd3
  } lsd_bank_state_e;

  // Job configuration, one table entry
  typedef struct packed {
    logic [CLIP_W-1:0] llr_clip;
    logic [3:0]        llr_shift;
    logic [3:0]        k;
    lsd_mod_e          modulation;
    logic [2:0]        nr;
    logic [2:0]        nt;
  } lsd_cfg_t;

  localparam lsd_cfg_t CFG_RESET = '{
      llr_clip: 7'd127,
      llr_shift: 4'd0,
      k: 4'd4,
      modulation: MOD_QPSK,
      nr: 3'd1,
      nt: 3'd1
  };

  typedef struct packed {
    logic signed [IQ_W-1:0] im;
    logic signed [IQ_W-1:0] re;
  } lsd_iq_t;

  typedef struct packed {
    logic signed [QH_W-1:0] im;
    logic signed [QH_W-1:0] re;
  } lsd_qh_t;

  // One channel store entry: Q^H rows, R scaled by the constellation step, permutation,
  // inverse noise variance and the bias coefficient
  typedef struct packed {
    logic [BETA_W-1:0]                 beta;
    logic [INV_NV_W-1:0]               inv_nv;
    logic [MAX_NT-1:0][1:0]            perm;
    logic [NUM_R-1:0][R_W-1:0]         r;
    logic [NUM_QH-1:0][$bits(lsd_qh_t)-1:0] qh;
  } lsd_chan_entry_t;

  localparam int unsigned CHAN_ENTRY_W = $bits(lsd_chan_entry_t);

  // Vector context handed to a core
  typedef struct packed {
    logic [3:0]                      k;
    lsd_mod_e                        modulation;
    logic [2:0]                      nt;
    logic [NUM_R-1:0][R_W-1:0]       r;
    logic [MAX_LEVELS-1:0][Z_W-1:0]  z;
  } lsd_ctx_t;

  // Side data that travels with a vector from the store read to the LLR unit
  typedef struct packed {
    logic                  last;
    logic                  error;
    logic [SUB_W-1:0]      subcarrier;
    logic [CLIP_W-1:0]     llr_clip;
    logic [3:0]            llr_shift;
    lsd_mod_e              modulation;
    logic [2:0]            nt;
    logic [BETA_W-1:0]     beta;
    logic [INV_NV_W-1:0]   inv_nv;
    logic [MAX_NT-1:0][1:0] perm;
  } lsd_side_t;

  // Survivor list entry
  typedef struct packed {
    logic [PED_W-1:0]          ped;
    logic [LABEL_W-1:0]        label;
    logic signed [B_W-1:0]     b;
  } lsd_entry_t;

  // Finished candidate
  typedef struct packed {
    logic [PED_W-1:0]   ped;
    logic [LABEL_W-1:0] label;
  } lsd_cand_t;

  typedef struct packed {
    logic                          valid;
    logic [3:0]                    count;
    logic [MAX_K-1:0][$bits(lsd_cand_t)-1:0] cand;
  } lsd_cand_list_t;

  // Constellation step A, rounded to 16 fraction bits, and A squared
  function automatic logic [16:0] step_q16(input lsd_mod_e modulation);
    case (modulation)
      MOD_QPSK:   return 17'd46341;
      MOD_QAM16:  return 17'd20724;
      MOD_QAM64:  return 17'd10112;
      default:    return 17'd5026;
    endcase
  endfunction

  function automatic logic [16:0] step_sq_q16(input lsd_mod_e modulation);
    case (modulation)
      MOD_QPSK:   return 17'd32768;
      MOD_QAM16:  return 17'd6554;
      MOD_QAM64:  return 17'd1560;
      default:    return 17'd386;
    endcase
  endfunction

  // Points per real dimension and Gray bits per dimension
  function automatic int unsigned pam_points(input lsd_mod_e modulation);
    return 2 << modulation;
  endfunction

  function automatic int unsigned bits_per_dim(input lsd_mod_e modulation);
    return int'(modulation) + 1;
  endfunction

  // Children per parent at tree level (2 to 2 Nt)
  function automatic int unsigned child_count(input lsd_mod_e modulation, input int unsigned level);
    int unsigned points;
    points = pam_points(modulation);
    if (level < 2) return points;
    return (points < MAX_CHILDREN) ? points : MAX_CHILDREN;
  endfunction

  function automatic int unsigned min_u(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic int unsigned max_u(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Early issues at a level change, from the list size and child count of the finishing level
  function automatic int unsigned early_issues(input int unsigned size, input int unsigned children);
    int unsigned first;
    int unsigned second;
    first  = (size >= 1 + 2 * children) ? 1 : 0;
    second = (size >= first + 1 + children) ? 1 : 0;
    return first + second;
  endfunction

  // Root list size
  function automatic int unsigned root_size(input lsd_mod_e modulation, input int unsigned k);
    return min_u(k, pam_points(modulation));
  endfunction

  // P: slot cycles per vector
  function automatic int unsigned calc_p(input int unsigned nt, input lsd_mod_e modulation,
                                         input int unsigned k);
    int unsigned parents;
    int unsigned size;
    int unsigned children;
    int unsigned last_issue;
    parents = root_size(modulation, k);
    last_issue = parents - 1;
    for (int unsigned level = 2; level < 2 * nt; level++) begin
      children = child_count(modulation, level);
      size = min_u(k, parents * children);
      last_issue = last_issue + 2 + size - early_issues(size, children);
      parents = size;
    end
    return last_issue + 1;
  endfunction

  // II: cycles between accepted vectors of one job
  function automatic int unsigned calc_ii(input int unsigned nt, input lsd_mod_e modulation,
                                          input int unsigned k, input int unsigned num_cores);
    int unsigned p;
    int unsigned ii;
    p  = calc_p(nt, modulation, k);
    ii = max_u((p + num_cores - 1) / num_cores, nt);
    ii = max_u(ii, (2 * p + T_ROOT + 1 + 4 * num_cores - 1) / (4 * num_cores));
    return ii;
  endfunction

  // L: cycles from the accepted vector beat to its LLR beat
  function automatic int unsigned calc_l(input int unsigned nt, input lsd_mod_e modulation,
                                         input int unsigned k);
    return 2 * calc_p(nt, modulation, k) + 2 * nt + LATENCY_BASE;
  endfunction

  // Figures of one configuration
  typedef struct packed {
    logic [3:0] s1;
    logic [8:0] l;
    logic [7:0] ii;
    logic [7:0] p;
  } lsd_timing_t;

  function automatic lsd_timing_t timing_of(input int unsigned nt, input lsd_mod_e modulation,
                                            input int unsigned k, input int unsigned num_cores);
    lsd_timing_t timing;
    timing.p  = 8'(calc_p(nt, modulation, k));
    timing.ii = 8'(calc_ii(nt, modulation, k, num_cores));
    timing.l  = 9'(calc_l(nt, modulation, k));
    timing.s1 = 4'(root_size(modulation, k));
    return timing;
  endfunction

  // Matrix or end-of-job marker from the job interface to the QR unit
  typedef struct packed {
    logic                                     marker;
    logic                                     bank;
    logic [SUB_W-1:0]                         subcarrier;
    lsd_mod_e                                 modulation;
    logic [2:0]                               nr;
    logic [2:0]                               nt;
    logic [NV_W-1:0]                          nv;
    logic [MAX_NR-1:0][MAX_NT-1:0][$bits(lsd_iq_t)-1:0] h;
  } lsd_qr_in_t;

  // Store write from the QR unit
  typedef struct packed {
    logic             bank;
    logic [SUB_W-1:0] subcarrier;
    lsd_chan_entry_t  entry;
  } lsd_store_wr_t;

  // Legal table entry
  function automatic logic cfg_legal(input lsd_cfg_t cfg);
    return (cfg.nt >= 3'd1) && (cfg.nt <= 3'(MAX_NT)) && (cfg.nr >= cfg.nt) &&
        (cfg.nr <= 3'(MAX_NR)) && (cfg.k >= 4'(MIN_K)) && (cfg.k <= 4'(MAX_K));
  endfunction

endpackage

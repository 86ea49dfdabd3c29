// =============================================================================
// dzg_polar_pkg.sv : polar decoder widths, structs, codes and timing
// =============================================================================

`ifndef DZG_POLAR_NMAX_LOG
`define DZG_POLAR_NMAX_LOG 10
`endif

`ifndef DZG_POLAR_LMAX
`define DZG_POLAR_LMAX 8
`endif

`ifndef DZG_POLAR_P
`define DZG_POLAR_P 32
`endif

package dzg_polar_pkg;

  // ===========================================================================
  // Build size
  // ===========================================================================

  localparam int NMAX_LOG    = `DZG_POLAR_NMAX_LOG;
  localparam int N_MAX       = 1 << NMAX_LOG;
  localparam int N_MIN_LOG   = 5;
  localparam int L_MAX       = `DZG_POLAR_LMAX;
  localparam int P           = `DZG_POLAR_P;
  localparam int P_LOG       = $clog2(P);
  localparam int SLOT_W      = (L_MAX > 1) ? $clog2(L_MAX) : 1;
  localparam int LLOG_W      = 2;

  // stage numbers 0 (leaves) to NMAX_LOG (channel)
  localparam int STAGE_W     = $clog2(NMAX_LOG + 1);
  localparam int LEAF_W      = NMAX_LOG;
  localparam int NLOG_W      = $clog2(NMAX_LOG + 1);

  // rows of P values; the largest stored stage is NMAX_LOG - 1
  localparam int ROWS_MAX    = (N_MAX / 2 > P) ? (N_MAX / 2 / P) : 1;
  localparam int ROW_W       = (ROWS_MAX > 1) ? $clog2(ROWS_MAX) : 1;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  localparam int TAG_W       = 16;
  localparam int FIELD_W     = 16;
  localparam int A_W         = 10;
  localparam int E_W         = 14;
  localparam int K_W         = 10;
  localparam int ERR_W       = 4;
  localparam int BEAT_LLRS   = 16;
  localparam int LLR_IN_W    = 8;

  localparam int A_MIN       = 12;
  localparam int A_MAX       = 1012;
  localparam int A_CRC6_MAX  = 19;
  localparam int E_MAX       = 8192;
  localparam int N_PC        = 3;
  localparam int N_WM_EDGE   = 192;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // channel values after saturation, and stage values, two's complement with
  // a symmetric range
  localparam int CH_W        = 5;
  localparam int CH_MAX      = (1 << (CH_W - 1)) - 1;
  localparam int LLR_W       = 7;
  localparam int LLR_MAX     = (1 << (LLR_W - 1)) - 1;
  localparam int MAG_W       = LLR_W - 1;

  // absolute path metric, at most N_MAX * LLR_MAX
  localparam int PM_W        = $clog2(N_MAX * LLR_MAX + 1);

  // penalty of one rate-0 row, at most P * LLR_MAX
  localparam int PEN_W       = $clog2(P * LLR_MAX + 1);

  // CRC registers of every path, CRC6 in the low bits
  localparam int CRC_W       = 11;
  localparam logic [10:0] CRC11_POLY = 11'h621;
  localparam logic [10:0] CRC6_POLY  = 11'h021;
  localparam int PC_W        = 5;

  // ===========================================================================
  // Buffers
  // ===========================================================================

  localparam int BANKS       = 2;
  localparam int MAPS        = 3;
  localparam int MAP_W       = 2;
  localparam int TBUFS       = 3;
  localparam int TBUF_W      = 2;
  localparam int HALVES      = 2;
  localparam int DESC_DEPTH  = 4;
  localparam int JOBQ_DEPTH  = 4;

  // traceback row: one entry per slot
  localparam int TB_ENTRY_W  = SLOT_W + 1;
  localparam int TB_ROW_W    = L_MAX * TB_ENTRY_W;
  localparam int TB_DEPTH    = N_MAX;

  // channel half array: N_MAX / 2 values, written sixteen at a time
  localparam int HALF_VALUES = N_MAX / 2;
  localparam int HALF_BEATS  = (HALF_VALUES >= BEAT_LLRS) ? (HALF_VALUES / BEAT_LLRS) : 1;
  localparam int HBEAT_W     = (HALF_BEATS > 1) ? $clog2(HALF_BEATS) : 1;

  // ===========================================================================
  // Schedule timing, cycles
  // ===========================================================================

  // An information leaf takes its issue cycle and two more, a frozen or PC
  // leaf one, a stage or rate-0 node max(1, 2^s / P). Three cycles close a
  // job before the next job's first operation can issue.
  localparam int INFO_LEAF_CYCLES = 3;
  localparam int JOB_END_CYCLES   = 3;

  // ===========================================================================
  // Codes
  // ===========================================================================

  localparam logic [ERR_W-1:0] ERR_NONE     = 4'd0;
  localparam logic [ERR_W-1:0] ERR_A        = 4'd1;
  localparam logic [ERR_W-1:0] ERR_E        = 4'd2;
  localparam logic [ERR_W-1:0] ERR_LIST     = 4'd3;
  localparam logic [ERR_W-1:0] ERR_RESERVED = 4'd4;
  localparam logic [ERR_W-1:0] ERR_SHORT    = 4'd5;
  localparam logic [ERR_W-1:0] ERR_LONG     = 4'd6;
  localparam logic [ERR_W-1:0] ERR_ABORTED  = 4'd7;
  localparam int               ERR_CODES    = 8;

  typedef enum logic [1:0] {
    RM_REPEAT  = 2'd0,
    RM_PUNCT   = 2'd1,
    RM_SHORTEN = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    LEAF_FROZEN = 2'd0,
    LEAF_INFO   = 2'd1,
    LEAF_PC     = 2'd2
  } leaf_type_e;

  typedef enum logic [1:0] {
    OP_STAGE = 2'd0,
    OP_RATE0 = 2'd1,
    OP_LEAF  = 2'd2
  } op_kind_e;

  // ===========================================================================
  // Header beat
  // ===========================================================================

  typedef struct packed {
    logic [71:0]        reserved;
    logic [7:0]         list;
    logic [FIELD_W-1:0] e;
    logic [FIELD_W-1:0] a;
    logic [TAG_W-1:0]   tag;
  } polar_header_t;

  // ===========================================================================
  // Job descriptor: ingress to construct to sched to egress
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [ERR_W-1:0]  err;
    logic [A_W-1:0]    a;
    logic [E_W-1:0]    e;
    logic [K_W-1:0]    k;
    logic [NLOG_W-1:0] n_log;
    logic              crc11;
    logic              pc;
    logic              pc_wm;
    rm_mode_e          mode;
    logic [LLOG_W-1:0] list_log;
    logic              bank;
    logic [MAP_W-1:0]  map;
  } polar_desc_t;

  // ===========================================================================
  // Schedule operation: sched to pe, psum and list, one per issue cycle
  // ===========================================================================

  // stage is the destination stage (0 for a leaf), row the row of P values
  // within the node, leaf the node's first leaf index
  typedef struct packed {
    op_kind_e           kind;
    logic               g;
    logic               root;
    logic [STAGE_W-1:0] stage;
    logic [ROW_W-1:0]   row;
    logic               last;
    logic [LEAF_W-1:0]  leaf;
    leaf_type_e         ltype;
  } polar_op_t;

  // Job context held by sched for the job in decode
  typedef struct packed {
    logic [NLOG_W-1:0] n_log;
    logic [K_W-1:0]    k;
    logic              crc11;
    logic [LLOG_W-1:0] list_log;
    logic              bank;
    logic [MAP_W-1:0]  map;
    logic [TBUF_W-1:0] tbuf;
  } polar_ctx_t;

  // ===========================================================================
  // Partial-sum update: list to psum
  // ===========================================================================

  // A completed node of 2^stage leaves from leaf: a leaf with its bit, or a
  // rate-0 node whose bits are zero. With copy, each slot first takes its
  // parent's partial sums.
  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    logic [LEAF_W-1:0]  leaf;
    logic               copy;
  } polar_psum_upd_t;

  // ===========================================================================
  // Traceback and result record: list to egress
  // ===========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0] parent;
    logic              bit_value;
  } polar_tb_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              crc_pass;
    logic [PM_W-1:0]   metric;
    logic [SLOT_W-1:0] rank;
  } polar_result_t;

  // ===========================================================================
  // Job token: sched to egress, in job order
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [ERR_W-1:0]  err;
    logic [A_W-1:0]    a;
    logic [K_W-1:0]    k;
    logic [LLOG_W-1:0] list_log;
    logic [TBUF_W-1:0] tbuf;
  } polar_token_t;

  // ===========================================================================
  // Status beat
  // ===========================================================================

  typedef struct packed {
    logic [7:0]         reserved_hi;
    logic [23:0]        metric;
    logic [3:0]         list;
    logic               reserved_mid;
    logic [2:0]         rank;
    logic [1:0]         reserved_lo;
    logic [ERR_W-1:0]   err;
    logic               aborted;
    logic               crc_pass;
    logic [TAG_W-1:0]   tag;
  } polar_status_t;

  // ===========================================================================
  // Egress job: traceback to output, in job order
  // ===========================================================================

  localparam int PHALF_W     = (HALVES > 1) ? $clog2(HALVES) : 1;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ERR_W-1:0]   err;
    logic [A_W-1:0]     a;
    logic [LLOG_W-1:0]  list_log;
    logic [PHALF_W-1:0] half;
    logic               crc_pass;
    logic [SLOT_W-1:0]  rank;
    logic [PM_W-1:0]    metric;
  } polar_egress_job_t;

endpackage

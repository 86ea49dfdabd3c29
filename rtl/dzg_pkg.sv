// =============================================================================
// dzg_pkg.sv : shared widths, structs, codes and latencies
// =============================================================================

`ifndef DZG_NW
`define DZG_NW 32
`endif

package dzg_pkg;

  // ===========================================================================
  // Build size
  // ===========================================================================

  localparam int NW         = `DZG_NW;
  localparam int K_MAX      = 6144;
  localparam int K_MIN      = 40;
  localparam int LANE_W     = (NW > 1) ? $clog2(NW) : 1;
  localparam int ROWS       = K_MAX / NW;
  localparam int ROW_W      = $clog2(ROWS);
  localparam int GROUP_SIZE = (NW < 8) ? NW : 8;
  localparam int GROUPS     = NW / GROUP_SIZE;
  localparam int FOLDS      = (NW < 8) ? 1 : NW / 8;
  localparam int FOLD_W     = (FOLDS > 1) ? $clog2(FOLDS) : 1;
  localparam int NLOG_W     = 3;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  localparam int K_W        = 13;
  localparam int K_FIELD_W  = 16;
  localparam int SEG_W      = 12;
  localparam int TAG_W      = 16;
  localparam int FILL_W     = 6;
  localparam int FILL_MAX   = 63;
  localparam int QPP_W      = 13;
  localparam int ITER_W     = 4;
  localparam int HALF_W     = 5;
  localparam int CRC_W      = 24;
  localparam int ERR_W      = 4;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  localparam int LLR_IN_W   = 8;
  localparam int LLR_W      = 6;
  localparam int LLR_MAX    = 31;
  localparam int EXT_W      = 7;
  localparam int EXT_MAX    = 63;
  localparam int SM_W       = 10;
  localparam int NII_W      = 7;
  localparam int NII_MAX    = 63;
  localparam int NII_MIN    = -64;
  localparam int STATES     = 8;
  localparam int WIN_LEN    = 16;
  localparam int WORD_ROWS  = 16;
  localparam int TAILS      = 12;
  localparam int STREAMS    = 3;
  localparam int BEAT_LLRS  = 16;

  // known-state vector entry for states other than 0
  localparam logic signed [NII_W-1:0] NII_KNOWN = NII_W'(NII_MIN);

  // ===========================================================================
  // Memory shapes
  // ===========================================================================

  localparam int LLR_WORD_W   = WORD_ROWS * LLR_W;
  localparam int LLR_WORDS    = STREAMS * (ROWS / WORD_ROWS);
  localparam int LLR_ADDR_W   = $clog2(LLR_WORDS);
  localparam int NII_ENTRIES  = ROWS / WIN_LEN;
  localparam int NII_ROWS     = 2 * NII_ENTRIES;
  localparam int NII_ROW_W    = $clog2(NII_ROWS);
  localparam int NII_VEC_W    = (STATES - 1) * NII_W;

  // ===========================================================================
  // Pipeline latencies, cycles
  // ===========================================================================

  // step control to read address at the extrinsic memory
  localparam int QPP_RD_LAT   = 2;
  localparam int EXT_RD_LAT   = 1;
  localparam int XBAR_RD_LAT  = 2;
  // step control to worker input ports
  localparam int IN_LAT       = QPP_RD_LAT + EXT_RD_LAT + XBAR_RD_LAT;
  // input of the step after a window's end to output of the window's last step
  localparam int SISO_LAT     = 9;
  // write step control to write lanes at the crossbar input
  localparam int QPP_WR_LAT   = 2;
  localparam int XBAR_WR_LAT  = 2;
  // configuration announced ahead of the first step control
  localparam int PRE_LEAD     = 8;

  // ===========================================================================
  // Codes
  // ===========================================================================

  typedef enum logic [1:0] {
    CRC_SEL_NONE = 2'd0,
    CRC_SEL_A    = 2'd1,
    CRC_SEL_B    = 2'd2,
    CRC_SEL_BAD  = 2'd3
  } crc_sel_e;

  typedef enum logic [1:0] {
    STOP_OFF       = 2'd0,
    STOP_CRC       = 2'd1,
    STOP_AGREE     = 2'd2,
    STOP_CRC_AGREE = 2'd3
  } stop_mode_e;

  typedef enum logic {
    ALG_LOG_MAP = 1'b0,
    ALG_MAX_LOG = 1'b1
  } alg_e;

  typedef enum logic [ERR_W-1:0] {
    ERR_NONE     = 4'd0,
    ERR_K        = 4'd1,
    ERR_FILLER   = 4'd2,
    ERR_F1       = 4'd3,
    ERR_F2       = 4'd4,
    ERR_ITER     = 4'd5,
    ERR_CRC_SEL  = 4'd6,
    ERR_STOP     = 4'd7,
    ERR_RESERVED = 4'd8,
    ERR_SHORT    = 4'd9,
    ERR_LONG     = 4'd10,
    ERR_ABORTED  = 4'd11
  } err_e;

  // ===========================================================================
  // Stream formats
  // ===========================================================================

  typedef struct packed {
    logic [38:0]        reserved;
    stop_mode_e         stop_mode;
    crc_sel_e           crc_sel;
    alg_e               alg;
    logic [ITER_W-1:0]  max_iter;
    logic [15:0]        f2;
    logic [15:0]        f1;
    logic [15:0]        fill;
    logic [15:0]        k;
    logic [TAG_W-1:0]   tag;
  } hdr_t;

  typedef struct packed {
    logic [15:0]          reserved;
    logic [K_FIELD_W-1:0] k;
    logic [3:0]           reserved_err;
    err_e                 err;
    logic                 aborted;
    logic                 crc_pass;
    logic                 crc_checked;
    logic [HALF_W-1:0]    halves;
    logic [TAG_W-1:0]     tag;
  } status_t;

  // ===========================================================================
  // Job descriptor and geometry
  // ===========================================================================

  // k is the whole header field, so that a rejected job reports it
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [K_FIELD_W-1:0] k;
    logic [FILL_W-1:0]  fill;
    logic [QPP_W-1:0]   f1;
    logic [QPP_W-1:0]   f2;
    logic [ITER_W-1:0]  max_iter;
    alg_e               alg;
    crc_sel_e           crc_sel;
    stop_mode_e         stop_mode;
    logic [CRC_W-1:0]   crc_poly;
    err_e               err;
    logic               llr_half;
  } desc_t;

  typedef struct packed {
    logic [NLOG_W-1:0]  n_log2;
    logic [K_W-1:0]     w;
    logic [SEG_W-1:0]   s0;
    logic [SEG_W-1:0]   s1;
  } geom_t;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [K_FIELD_W-1:0] k;
    logic [FILL_W-1:0]  fill;
    logic [HALF_W-1:0]  halves;
    crc_sel_e           crc_sel;
    logic [CRC_W-1:0]   crc_poly;
    err_e               err;
    logic               hb_half;
  } done_t;

  typedef struct packed {
    logic               code;
    logic               first_of_job;
    logic               first_of_code;
    alg_e               alg;
    logic               llr_half;
    logic               hb_half;
    geom_t              geom;
  } hi_cfg_t;

  // ===========================================================================
  // Schedule
  // ===========================================================================

  // Segment 0 reads down from step S0 - 1 and segment 1 up from S0. The flags
  // follow the read order, so the last read of a segment 0 window is its
  // lowest step.
  typedef struct packed {
    logic                 valid;
    logic                 seg;
    logic                 seg_first;
    logic                 seg_last;
    logic                 win_first;
    logic                 win_last;
    logic [K_W-1:0]       step;
    logic                 nii_valid;
    logic [FOLD_W-1:0]    nii_fold;
    logic [NII_ROW_W-1:0] nii_row;
  } step_t;

  // A window is written in the reverse of its read order, ascending in
  // segment 0 and descending in segment 1.
  typedef struct packed {
    logic                 valid;
    logic                 seg;
    logic                 win_first;
    logic [K_W-1:0]       step;
  } wstep_t;

  // ===========================================================================
  // Datapath words
  // ===========================================================================

  typedef struct packed {
    logic                     hard;
    logic signed [LLR_W-1:0]  sys;
    logic signed [EXT_W-1:0]  ext;
  } ext_word_t;

  localparam int EXT_WORD_W = $bits(ext_word_t);

  typedef logic signed [STATES-1:1][NII_W-1:0] nii_vec_t;
  typedef logic [STATES-1:0][SM_W-1:0]         sm_vec_t;

  typedef struct packed {
    logic                      valid;
    logic [ROW_W-1:0]          row;
    logic [FOLD_W-1:0]         fold;
    logic [GROUPS-1:0]         group_en;
    logic [NW-1:0]             active;
    logic [NW-1:0][LANE_W-1:0] lane;
  } lanes_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic geom_t geom_of_k(input logic [K_W-1:0] k);
    geom_t geom;
    geom.n_log2 = '0;
    for (int i = 1; i <= 5; i++) begin
      if (((1 << i) <= NW) && ((k & K_W'((1 << i) - 1)) == '0) && ((k >> i) >= K_W'(32))) begin
        geom.n_log2 = NLOG_W'(i);
      end
    end
    geom.w  = k >> geom.n_log2;
    geom.s0 = SEG_W'((int'(geom.w) + 1) >> 1);
    geom.s1 = SEG_W'(int'(geom.w) >> 1);
    return geom;
  endfunction

  // boundary vector: normalize to state 0 and saturate to NII_W bits
  function automatic nii_vec_t boundary_of(input sm_vec_t metric);
    nii_vec_t               vec;
    logic signed [SM_W-1:0] diff;
    for (int s = 1; s < STATES; s++) begin
      diff = $signed(metric[s] - metric[0]);
      if (diff > SM_W'(NII_MAX)) vec[s] = NII_W'(NII_MAX);
      else if (diff < SM_W'(NII_MIN)) vec[s] = NII_W'(NII_MIN);
      else vec[s] = NII_W'(diff);
    end
    return vec;
  endfunction

  function automatic logic [GROUPS-1:0] fold_groups(input logic [NLOG_W-1:0] n_log2,
                                                    input logic [FOLD_W-1:0] fold);
    logic [GROUPS-1:0] groups;
    int                span_log2;
    span_log2 = (int'(n_log2) > $clog2(GROUP_SIZE)) ? int'(n_log2) - $clog2(GROUP_SIZE) : 0;
    groups    = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if ((g >> span_log2) == int'(fold)) groups[g] = 1'b1;
    end
    return groups;
  endfunction

endpackage

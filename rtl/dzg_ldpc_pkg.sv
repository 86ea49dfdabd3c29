// =============================================================================
// dzg_ldpc_pkg.sv : LDPC decoder widths, structs, codes and latencies
// =============================================================================

`ifndef DZG_LDPC_ZMAX
`define DZG_LDPC_ZMAX 384
`endif

package dzg_ldpc_pkg;

  // ===========================================================================
  // Build size
  // ===========================================================================

  localparam int Z_MAX       = `DZG_LDPC_ZMAX;
  localparam int Z_W         = 9;
  localparam int SHIFT_W     = 9;
  localparam int SET_W       = 3;
  localparam int SETS        = 8;

  // ===========================================================================
  // Base graphs
  // ===========================================================================

  localparam int COLS        = 68;
  localparam int COL_W       = 7;
  localparam int LAYERS_MAX  = 46;
  localparam int LAYER_W     = 6;
  localparam int DEG_MAX     = 19;
  localparam int EDGE_W      = 5;
  localparam int KB_MAX      = 22;
  localparam int KB_BG1      = 22;
  localparam int KB_BG2      = 10;
  localparam int M_MIN       = 4;
  localparam int M_MAX_BG1   = 46;
  localparam int M_MAX_BG2   = 42;
  localparam int EDGES_BG1   = 316;
  localparam int EDGES_BG2   = 197;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  localparam int TAG_W       = 16;
  localparam int FIELD_W     = 16;
  localparam int K_W         = 14;
  localparam int ITER_W      = 5;
  localparam int ITER_MAX    = 31;
  localparam int ALPHA_W     = 5;
  localparam int ALPHA_MAX   = 16;
  localparam int BETA_W      = 4;
  localparam int ERR_W       = 4;
  localparam int BEAT_LLRS   = 16;

  // crc_sel codes and lengths
  localparam logic [1:0] CRC_NONE  = 2'd0;
  localparam logic [1:0] CRC_24A   = 2'd1;
  localparam logic [1:0] CRC_24B   = 2'd2;
  localparam logic [1:0] CRC_16    = 2'd3;
  localparam int         CRC24_LEN = 24;
  localparam int         CRC16_LEN = 16;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  localparam int LLR_IN_W    = 8;
  localparam int CH_W        = 6;
  localparam int CH_MAX      = 31;
  localparam int APP_W       = 8;
  localparam int APP_MAX     = 127;
  localparam int V2C_W       = 8;
  localparam int V2C_MAX     = 127;
  localparam int MAG_W       = V2C_W - 1;
  localparam int C2V_MAG_W   = 5;
  localparam int C2V_MAX     = 31;
  localparam int ALPHA_FRAC  = 4;

  // ===========================================================================
  // Memory shapes
  // ===========================================================================

  localparam int WORD_W      = Z_MAX * APP_W;
  localparam int APP_DEPTH   = COLS;

  // C2V record per lane: min1, min2, min1 index, one V2C sign per edge and
  // the sign of their product
  localparam int REC_LANE_W  = 2 * C2V_MAG_W + EDGE_W + DEG_MAX + 1;
  localparam int REC_W       = Z_MAX * REC_LANE_W;
  localparam int REC_DEPTH   = LAYERS_MAX;

  // Update-side record per lane: min1, min2, min1 index, sign of the product
  localparam int UPD_LANE_W  = 2 * C2V_MAG_W + EDGE_W + 1;
  localparam int UPD_W       = Z_MAX * UPD_LANE_W;

  // V2C FIFO per lane: V2C and the hard decision of the value read
  localparam int FIFO_LANE_W = V2C_W + 1;
  localparam int FIFO_W      = Z_MAX * FIFO_LANE_W;
  localparam int FIFO_DEPTH  = 64;
  localparam int FIFO_PTR_W  = 6;

  // Hard-bit halves of egress, one row per information column
  localparam int HB_ROWS     = KB_MAX;

  // ===========================================================================
  // Pipeline, cycles
  // ===========================================================================

  // Issue at E0, APP read data at E1, rotated word at E3, V2C at E3, record
  // at E4. A layer's first write comes P_PIPE cycles after its last issue.
  localparam int SHIFT_LAT   = 2;
  localparam int GRAPH_LAT   = 4;
  localparam int P_PIPE      = 6;

  // Layers whose last edge has issued and whose update has not finished
  localparam int LAYERS_INFLIGHT = 3;

  // Edges issued and not yet written or dropped
  localparam int EDGES_INFLIGHT  = FIFO_DEPTH;

  // ===========================================================================
  // Error codes
  // ===========================================================================

  localparam logic [ERR_W-1:0] ERR_NONE     = 4'd0;
  localparam logic [ERR_W-1:0] ERR_Z        = 4'd1;
  localparam logic [ERR_W-1:0] ERR_M        = 4'd2;
  localparam logic [ERR_W-1:0] ERR_FILLER   = 4'd3;
  localparam logic [ERR_W-1:0] ERR_ITER     = 4'd4;
  localparam logic [ERR_W-1:0] ERR_ALPHA    = 4'd5;
  localparam logic [ERR_W-1:0] ERR_BETA     = 4'd6;
  localparam logic [ERR_W-1:0] ERR_CRC      = 4'd7;
  localparam logic [ERR_W-1:0] ERR_RESERVED = 4'd8;
  localparam logic [ERR_W-1:0] ERR_SHORT    = 4'd9;
  localparam logic [ERR_W-1:0] ERR_LONG     = 4'd10;
  localparam logic [ERR_W-1:0] ERR_ABORTED  = 4'd11;

  // ===========================================================================
  // Header beat
  // ===========================================================================

  typedef struct packed {
    logic [43:0]        reserved;
    logic [1:0]         crc_sel;
    logic               stop;
    logic               bg;
    logic [7:0]         beta;
    logic [7:0]         alpha;
    logic [7:0]         max_iter;
    logic [7:0]         m;
    logic [FIELD_W-1:0] f;
    logic [FIELD_W-1:0] z;
    logic [TAG_W-1:0]   tag;
  } ldpc_header_t;

  // ===========================================================================
  // Job descriptor, ingress to ctrl
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] z_field;
    logic [FIELD_W-1:0] f_field;
    logic [ERR_W-1:0]   err;
    logic               bank;
    logic               bg;
    logic [SET_W-1:0]   set;
    logic [Z_W-1:0]     z;
    logic [LAYER_W-1:0] m;
    logic [K_W-1:0]     k_prime;
    logic [ITER_W-1:0]  max_iter;
    logic [ALPHA_W-1:0] alpha;
    logic [BETA_W-1:0]  beta;
    logic               stop;
    logic [1:0]         crc_sel;
  } ldpc_desc_t;

  // ===========================================================================
  // Edge, graph to ctrl to shift to cnu
  // ===========================================================================

  typedef struct packed {
    logic               bank;
    logic [LAYER_W-1:0] layer;
    logic [EDGE_W-1:0]  index;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic               first;
    logic               last;
    logic               first_iter;
    logic               spec;
  } ldpc_edge_t;

  // Table lookup: base graph, set and Z of the job, position in the layer
  typedef struct packed {
    logic               bg;
    logic [SET_W-1:0]   set;
    logic [Z_W-1:0]     z;
  } ldpc_graph_job_t;

  // ===========================================================================
  // Per-bank context read by the datapath
  // ===========================================================================

  typedef struct packed {
    logic [Z_W-1:0]     z;
    logic [ALPHA_W-1:0] alpha;
    logic [BETA_W-1:0]  beta;
  } ldpc_ctx_t;

  // ===========================================================================
  // Events, cnu to ctrl
  // ===========================================================================

  // One per edge, in issue order, when its APP write is done or dropped
  typedef struct packed {
    logic               bank;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic               dropped;
  } ldpc_write_evt_t;

  // One per layer, with its last write event: parity of every check zero and
  // no hard decision changed by the layer's writes, lanes below Z only
  typedef struct packed {
    logic               bank;
    logic               ok;
    logic               dropped;
  } ldpc_layer_evt_t;

  // ===========================================================================
  // Job end, ctrl to egress, in job order
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic [FIELD_W-1:0]        z_field;
    logic [FIELD_W-1:0]        f_field;
    logic [ERR_W-1:0]          err;
    logic                      bank;
    logic                      bg;
    logic [Z_W-1:0]            z;
    logic [K_W-1:0]            k_prime;
    logic [ITER_W-1:0]         iterations;
    logic                      converged;
    logic [1:0]                crc_sel;
    logic [KB_MAX*SHIFT_W-1:0] rot;
  } ldpc_job_end_t;

  // ===========================================================================
  // Status beat, egress to the stream and to regs
  // ===========================================================================

  typedef struct packed {
    logic [FIELD_W-1:0] f_field;
    logic [FIELD_W-1:0] z_field;
    logic [2:0]         reserved;
    logic               converged;
    logic [ERR_W-1:0]   err;
    logic               aborted;
    logic               crc_pass;
    logic               crc_checked;
    logic [ITER_W-1:0]  iterations;
    logic [TAG_W-1:0]   tag;
  } ldpc_status_t;

  // ===========================================================================
  // Per-lane layouts of the record, update record and FIFO words
  // ===========================================================================

  typedef struct packed {
    logic                 sign;
    logic [DEG_MAX-1:0]   signs;
    logic [EDGE_W-1:0]    idx;
    logic [C2V_MAG_W-1:0] m2;
    logic [C2V_MAG_W-1:0] m1;
  } ldpc_rec_lane_t;

  typedef struct packed {
    logic                 sign;
    logic [EDGE_W-1:0]    idx;
    logic [C2V_MAG_W-1:0] m2;
    logic [C2V_MAG_W-1:0] m1;
  } ldpc_upd_lane_t;

  typedef struct packed {
    logic             hard;
    logic [V2C_W-1:0] v2c;
  } ldpc_fifo_lane_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SET_W-1:0] set_of_z(input logic [Z_W-1:0] z);
    logic [Z_W-1:0] odd;
    odd = z;
    for (int i = 0; i < Z_W - 1; i++) begin
      if (!odd[0]) odd = odd >> 1;
    end
    case (odd)
      9'd1:    set_of_z = 3'd0;
      9'd3:    set_of_z = 3'd1;
      9'd5:    set_of_z = 3'd2;
      9'd7:    set_of_z = 3'd3;
      9'd9:    set_of_z = 3'd4;
      9'd11:   set_of_z = 3'd5;
      9'd13:   set_of_z = 3'd6;
      default: set_of_z = 3'd7;
    endcase
  endfunction

endpackage

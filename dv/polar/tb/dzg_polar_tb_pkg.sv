// =============================================================================
// dzg_polar_tb_pkg.sv : polar testbench register map and status fields
// =============================================================================

package dzg_polar_tb_pkg;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam logic [11:0] REG_ID           = 12'h000;
  localparam logic [11:0] REG_VERSION      = 12'h004;
  localparam logic [11:0] REG_CONFIG       = 12'h008;
  localparam logic [11:0] REG_CTRL         = 12'h00C;
  localparam logic [11:0] REG_STATUS       = 12'h010;
  localparam logic [11:0] REG_ERR_STATUS   = 12'h014;
  localparam logic [11:0] REG_JOBS_IN      = 12'h018;
  localparam logic [11:0] REG_JOBS_OUT     = 12'h01C;
  localparam logic [11:0] REG_JOBS_ERR     = 12'h020;
  localparam logic [11:0] REG_JOBS_ABORTED = 12'h024;
  localparam logic [11:0] REG_CRC_FAILS    = 12'h028;

  localparam logic [31:0] ID_VALUE         = 32'h445A_504C;
  localparam logic [31:0] VERSION_VALUE    = 32'h0000_0001;

  localparam int          CTRL_SOFT_RESET  = 0;
  localparam int          CTRL_CLEAR       = 1;
  localparam int          STATUS_IN_RESET  = 1;

  localparam logic [1:0]  RESP_OKAY        = 2'b00;
  localparam logic [1:0]  RESP_SLVERR      = 2'b10;

  // ===========================================================================
  // Status beat
  // ===========================================================================

  localparam int ERR_NONE     = 0;
  localparam int ERR_LONG     = 6;
  localparam int ERR_ABORTED  = 7;

  typedef struct packed {
    logic [7:0]  reserved_hi;
    logic [23:0] metric;
    logic [3:0]  list;
    logic        reserved_mid;
    logic [2:0]  rank;
    logic [1:0]  reserved_lo;
    logic [3:0]  err;
    logic        aborted;
    logic        crc_pass;
    logic [15:0] tag;
  } status_t;

  // one line of jobs.txt
  typedef struct {
    int unsigned tag;
    int unsigned a;
    int unsigned e;
    int unsigned list;
    int unsigned err;
    bit          crc_pass;
    int unsigned rank;
    int unsigned metric;
    int unsigned decode_cycles;
  } job_t;

  // ===========================================================================
  // Phases
  // ===========================================================================

  // phases a reset or a check may ask for, and the beat a soft reset must
  // find held on the output
  localparam int PHASE_INPUT         = 0;
  localparam int PHASE_OUTPUT        = 1;
  localparam int PHASE_DECODING      = 2;
  localparam int HELD_STATUS_ONLY    = 3;
  localparam int HELD_FIRST_PAYLOAD  = 4;
  localparam int HELD_LAST_STATUS    = 5;
  localparam int HELD_FLOWING        = 6;

endpackage

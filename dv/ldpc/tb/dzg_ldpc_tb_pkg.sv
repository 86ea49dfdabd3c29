// =============================================================================
// dzg_ldpc_tb_pkg.sv : LDPC testbench register map and status fields
// =============================================================================

package dzg_ldpc_tb_pkg;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam logic [11:0] REG_ID            = 12'h000;
  localparam logic [11:0] REG_VERSION       = 12'h004;
  localparam logic [11:0] REG_CONFIG        = 12'h008;
  localparam logic [11:0] REG_CTRL          = 12'h00C;
  localparam logic [11:0] REG_STATUS        = 12'h010;
  localparam logic [11:0] REG_ERR_STATUS    = 12'h014;
  localparam logic [11:0] REG_JOBS_IN       = 12'h018;
  localparam logic [11:0] REG_JOBS_OUT      = 12'h01C;
  localparam logic [11:0] REG_JOBS_ERR      = 12'h020;
  localparam logic [11:0] REG_JOBS_ABORTED  = 12'h024;
  localparam logic [11:0] REG_ITERATIONS    = 12'h028;
  localparam logic [11:0] REG_NOT_CONVERGED = 12'h02C;
  localparam logic [11:0] REG_CRC_FAILS     = 12'h030;

  localparam logic [31:0] ID_VALUE          = 32'h445A_4C44;
  localparam logic [31:0] VERSION_VALUE     = 32'h0000_0001;

  localparam int          CTRL_SOFT_RESET   = 0;
  localparam int          CTRL_CLEAR        = 1;
  localparam int          STATUS_IN_RESET   = 1;

  localparam logic [1:0]  RESP_OKAY         = 2'b00;
  localparam logic [1:0]  RESP_SLVERR       = 2'b10;

  // ===========================================================================
  // Status beat
  // ===========================================================================

  localparam int ERR_NONE    = 0;
  localparam int ERR_LONG    = 10;
  localparam int ERR_ABORTED = 11;

  typedef struct packed {
    logic [15:0] f;
    logic [15:0] z;
    logic [2:0]  reserved;
    logic        converged;
    logic [3:0]  err;
    logic        aborted;
    logic        crc_pass;
    logic        crc_checked;
    logic [4:0]  iterations;
    logic [15:0] tag;
  } status_t;

  // one line of jobs.txt
  typedef struct {
    int unsigned tag;
    int unsigned iterations;
    bit          converged;
    bit          crc_checked;
    bit          crc_pass;
    int unsigned err;
  } job_t;

  // phases a reset or a check may ask for
  localparam int PHASE_INPUT    = 0;
  localparam int PHASE_OUTPUT   = 1;
  localparam int PHASE_DECODING = 2;

endpackage

// =============================================================================
// dzg_ldpc_egress_read.sv : bank readout into the hard-bit halves
// =============================================================================

module dzg_ldpc_egress_read
  import dzg_ldpc_pkg::*;
#(
    parameter int HB_ADDR_W = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // job records
    input  logic                          ctrl_egress_valid,
    output logic                          egress_ctrl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ldpc_job_end_t                 ctrl_egress_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          pack_read_room,
    output logic                          read_pack_push,
    output logic                          read_pack_half,
    // bank readout
    output logic                          egress_appmem_rd_valid,
    output logic                          egress_appmem_rd_bank,
    output logic          [    COL_W-1:0] egress_appmem_rd_col,
    input  logic          [    Z_MAX-1:0] appmem_egress_rd_hard,
    output logic                          egress_ingress_bank_free,
    // halves
    output logic                          read_hb_wr_en,
    output logic          [HB_ADDR_W-1:0] read_hb_wr_addr,
    output logic          [    Z_MAX-1:0] read_hb_wr_data,
    output logic          [          1:0] read_pack_full,
    input  logic                          pack_read_release,
    input  logic                          pack_read_release_half
);

  localparam int ROW_W = HB_ADDR_W - 1;

  // ===========================================================================
  // Half ownership
  // ===========================================================================

  typedef enum logic [1:0] {
    HALF_FREE = 2'd0,
    HALF_FILL = 2'd1,
    HALF_FULL = 2'd2
  } half_state_e;

  half_state_e [1:0] half_state_q;
  logic              next_half_q;
  logic              job_accept;
  logic              job_decoded;
  logic              read_start;
  logic              write_last;
  logic              write_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q <= {HALF_FREE, HALF_FREE};
      next_half_q  <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (read_start && (next_half_q == 1'(h))) half_state_q[h] <= HALF_FILL;
        else if (write_last && (write_half == 1'(h))) half_state_q[h] <= HALF_FULL;
        else if (pack_read_release && (pack_read_release_half == 1'(h)))
          half_state_q[h] <= HALF_FREE;
      end
      if (read_start) next_half_q <= ~next_half_q;
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) read_pack_full[h] = (half_state_q[h] == HALF_FULL);
  end

  // ===========================================================================
  // Record acceptance
  // ===========================================================================

  typedef enum logic {
    READ_IDLE = 1'b0,
    READ_COLS = 1'b1
  } read_state_e;

  read_state_e                      read_state_q;
  logic        [         COL_W-1:0] read_col_q;
  logic        [         COL_W-1:0] read_col_last_q;
  logic                             read_bank_q;
  logic                             read_half_q;
  logic        [           Z_W-1:0] read_z_q;
  logic        [KB_MAX*SHIFT_W-1:0] read_rot_q;
  logic                             read_last;
  logic                             read_can_start;

  // The next decoded job may start in the cycle of the last column read
  assign read_last      = (read_state_q == READ_COLS) && (read_col_q == read_col_last_q);
  assign read_can_start = ((read_state_q == READ_IDLE) || read_last) &&
                          (half_state_q[next_half_q] == HALF_FREE);

  // No record is taken while the datapath is in reset
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign job_decoded       = (ctrl_egress_job.err == ERR_NONE);
  assign egress_ctrl_ready = alive_q && pack_read_room && (!job_decoded || read_can_start);
  assign job_accept        = ctrl_egress_valid && egress_ctrl_ready;
  assign read_start        = job_accept && job_decoded;
  assign read_pack_push    = job_accept;
  assign read_pack_half    = next_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= READ_IDLE;
      read_col_q   <= '0;
    end else if (read_start) begin
      read_state_q <= READ_COLS;
      read_col_q   <= '0;
    end else if (read_last) begin
      read_state_q <= READ_IDLE;
    end else if (read_state_q == READ_COLS) begin
      read_col_q <= read_col_q + 1'b1;
    end
  end

  // Rotations shift down one column per read
  always_ff @(posedge clk) begin
    if (read_start) begin
      read_col_last_q <= ctrl_egress_job.bg ? COL_W'(KB_BG2 - 1) : COL_W'(KB_BG1 - 1);
      read_bank_q     <= ctrl_egress_job.bank;
      read_half_q     <= next_half_q;
      read_z_q        <= ctrl_egress_job.z;
      read_rot_q      <= ctrl_egress_job.rot;
    end else if (read_state_q == READ_COLS) begin
      read_rot_q <= read_rot_q >> SHIFT_W;
    end
  end

  assign egress_appmem_rd_valid = (read_state_q == READ_COLS);
  assign egress_appmem_rd_bank  = read_bank_q;
  assign egress_appmem_rd_col   = read_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) egress_ingress_bank_free <= 1'b0;
    else egress_ingress_bank_free <= read_last;
  end

  // ===========================================================================
  // Rotation back to natural order
  // ===========================================================================

  // A column stored in rotation r goes back by (Z - r) mod Z
  logic [SHIFT_W-1:0] rot_now;
  logic               shift_valid_s1_q;
  logic [SHIFT_W-1:0] shift_delta_s1_q;
  logic [    Z_W-1:0] shift_z_s1_q;
  logic [  ROW_W-1:0] row_s1_q;
  logic               half_s1_q;
  logic               last_s1_q;

  assign rot_now = read_rot_q[SHIFT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_valid_s1_q <= 1'b0;
    else shift_valid_s1_q <= (read_state_q == READ_COLS);
  end

  always_ff @(posedge clk) begin
    if (read_state_q == READ_COLS) begin
      shift_delta_s1_q <= (rot_now == '0) ? '0 : SHIFT_W'(read_z_q) - rot_now;
      shift_z_s1_q     <= read_z_q;
      row_s1_q         <= ROW_W'(read_col_q);
      half_s1_q        <= read_half_q;
      last_s1_q        <= read_last;
    end
  end

  logic             shift_valid_s2_q;
  logic [ROW_W-1:0] row_s2_q;
  logic             half_s2_q;
  logic             last_s2_q;
  logic [ROW_W-1:0] row_s3_q;
  logic             half_s3_q;
  logic             last_s3_q;
  logic             shift_out_valid;
  logic [Z_MAX-1:0] shift_out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_valid_s2_q <= 1'b0;
    else shift_valid_s2_q <= shift_valid_s1_q;
  end

  always_ff @(posedge clk) begin
    if (shift_valid_s1_q) begin
      row_s2_q  <= row_s1_q;
      half_s2_q <= half_s1_q;
      last_s2_q <= last_s1_q;
    end
    if (shift_valid_s2_q) begin
      row_s3_q  <= row_s2_q;
      half_s3_q <= half_s2_q;
      last_s3_q <= last_s2_q;
    end
  end

  dzg_ldpc_shift #(
      .LANES    (Z_MAX),
      .LANE_BITS(1)
  ) u_shift (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (shift_valid_s1_q),
      .in_delta (shift_delta_s1_q),
      .in_z     (shift_z_s1_q),
      .in_data  (appmem_egress_rd_hard),
      .out_valid(shift_out_valid),
      .out_data (shift_out_data)
  );

  // ===========================================================================
  // Half write
  // ===========================================================================

  assign read_hb_wr_en   = shift_out_valid;
  assign read_hb_wr_addr = {half_s3_q, row_s3_q};
  assign read_hb_wr_data = shift_out_data;
  assign write_last      = shift_out_valid && last_s3_q;
  assign write_half      = half_s3_q;

endmodule

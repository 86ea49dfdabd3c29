// =============================================================================
// dzg_ldpc_egress.sv : bank readout, hard-bit halves, packer, status
// =============================================================================

module dzg_ldpc_egress
  import dzg_ldpc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      hard_rst_n,
    input  logic                      regs_all_soft_reset,
    // job records
    input  logic                      ctrl_egress_valid,
    output logic                      egress_ctrl_ready,
    input  ldpc_job_end_t             ctrl_egress_job,
    // bank readout
    output logic                      egress_appmem_rd_valid,
    output logic                      egress_appmem_rd_bank,
    output logic          [COL_W-1:0] egress_appmem_rd_col,
    input  logic          [Z_MAX-1:0] appmem_egress_rd_hard,
    output logic                      egress_ingress_bank_free,
    // output stream
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic          [     63:0] m_axis_tdata,
    output logic                      m_axis_tlast,
    output logic                      m_axis_tuser,
    // registers
    output logic                      egress_regs_status_valid,
    output ldpc_status_t              egress_regs_status,
    output logic                      egress_regs_out_packet
);

  // Each half takes 32 rows of the RAM, of which HB_ROWS are used
  localparam int ROW_W     = $clog2(HB_ROWS);
  localparam int HB_ADDR_W = ROW_W + 1;
  localparam int HB_DEPTH  = 2 ** HB_ADDR_W;
  localparam int OUT_DEPTH = 4;
  localparam int COUNT_W   = $clog2(OUT_DEPTH + 1);

  // ===========================================================================
  // Readout
  // ===========================================================================

  logic                 pack_read_room;
  logic                 read_pack_push;
  logic                 read_pack_half;
  logic [          1:0] read_pack_full;
  logic                 pack_read_release;
  logic                 pack_read_release_half;
  logic                 read_hb_wr_en;
  logic [HB_ADDR_W-1:0] read_hb_wr_addr;
  logic [    Z_MAX-1:0] read_hb_wr_data;

  dzg_ldpc_egress_read #(
      .HB_ADDR_W(HB_ADDR_W)
  ) u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_egress_valid       (ctrl_egress_valid),
      .egress_ctrl_ready       (egress_ctrl_ready),
      .ctrl_egress_job         (ctrl_egress_job),
      .pack_read_room          (pack_read_room),
      .read_pack_push          (read_pack_push),
      .read_pack_half          (read_pack_half),
      .egress_appmem_rd_valid  (egress_appmem_rd_valid),
      .egress_appmem_rd_bank   (egress_appmem_rd_bank),
      .egress_appmem_rd_col    (egress_appmem_rd_col),
      .appmem_egress_rd_hard   (appmem_egress_rd_hard),
      .egress_ingress_bank_free(egress_ingress_bank_free),
      .read_hb_wr_en           (read_hb_wr_en),
      .read_hb_wr_addr         (read_hb_wr_addr),
      .read_hb_wr_data         (read_hb_wr_data),
      .read_pack_full          (read_pack_full),
      .pack_read_release       (pack_read_release),
      .pack_read_release_half  (pack_read_release_half)
  );

  // ===========================================================================
  // Hard-bit halves
  // ===========================================================================

  logic                 pack_hb_rd_en;
  logic [HB_ADDR_W-1:0] pack_hb_rd_addr;
  logic [    Z_MAX-1:0] hb_pack_rd_data;

  dzg_ram_1r1w #(
      .DEPTH(HB_DEPTH),
      .WIDTH(Z_MAX)
  ) u_halves (
      .clk    (clk),
      .rd_en  (pack_hb_rd_en),
      .rd_addr(pack_hb_rd_addr),
      .rd_data(hb_pack_rd_data),
      .wr_en  (read_hb_wr_en),
      .wr_addr(read_hb_wr_addr),
      .wr_data(read_hb_wr_data)
  );

  // ===========================================================================
  // Packer
  // ===========================================================================

  logic               pack_out_push;
  logic [       63:0] pack_out_data;
  logic               pack_out_status;
  logic               pack_out_first;
  logic [  TAG_W-1:0] pack_out_tag;
  logic [FIELD_W-1:0] pack_out_z_field;
  logic [FIELD_W-1:0] pack_out_f_field;
  logic [COUNT_W-1:0] out_pack_count;

  dzg_ldpc_egress_pack #(
      .OUT_DEPTH(OUT_DEPTH),
      .HB_ADDR_W(HB_ADDR_W)
  ) u_pack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .read_pack_push        (read_pack_push),
      .ctrl_egress_job       (ctrl_egress_job),
      .read_pack_half        (read_pack_half),
      .pack_read_room        (pack_read_room),
      .read_pack_full        (read_pack_full),
      .pack_read_release     (pack_read_release),
      .pack_read_release_half(pack_read_release_half),
      .pack_hb_rd_en         (pack_hb_rd_en),
      .pack_hb_rd_addr       (pack_hb_rd_addr),
      .hb_pack_rd_data       (hb_pack_rd_data),
      .pack_out_push         (pack_out_push),
      .pack_out_data         (pack_out_data),
      .pack_out_status       (pack_out_status),
      .pack_out_first        (pack_out_first),
      .pack_out_tag          (pack_out_tag),
      .pack_out_z_field      (pack_out_z_field),
      .pack_out_f_field      (pack_out_f_field),
      .out_pack_count        (out_pack_count)
  );

  // ===========================================================================
  // Output stream
  // ===========================================================================

  dzg_ldpc_egress_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hard_rst_n              (hard_rst_n),
      .regs_all_soft_reset     (regs_all_soft_reset),
      .pack_out_push           (pack_out_push),
      .pack_out_data           (pack_out_data),
      .pack_out_status         (pack_out_status),
      .pack_out_first          (pack_out_first),
      .pack_out_tag            (pack_out_tag),
      .pack_out_z_field        (pack_out_z_field),
      .pack_out_f_field        (pack_out_f_field),
      .out_pack_count          (out_pack_count),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (m_axis_tready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tuser            (m_axis_tuser),
      .egress_regs_status_valid(egress_regs_status_valid),
      .egress_regs_status      (egress_regs_status),
      .egress_regs_out_packet  (egress_regs_out_packet)
  );

endmodule

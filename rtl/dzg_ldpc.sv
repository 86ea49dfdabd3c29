// =============================================================================
// dzg_ldpc.sv : 5G NR layered LDPC decoder top level
// =============================================================================

module dzg_ldpc
  import dzg_ldpc_pkg::*;
(
    input logic aclk,
    input logic aresetn,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic        m_axis_tuser,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp
);

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic hard_rst_n;
  logic rst_n;
  logic regs_all_soft_reset;
  logic reset_regs_datapath_alive;

  dzg_reset_sync u_hard_reset_sync (
      .clk   (aclk),
      .arst_n(aresetn),
      .rst_n (hard_rst_n)
  );

  dzg_soft_reset u_soft_reset (
      .clk           (aclk),
      .hard_rst_n    (hard_rst_n),
      .soft_reset    (regs_all_soft_reset),
      .rst_n         (rst_n),
      .datapath_alive(reset_regs_datapath_alive)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // register port
  logic                          ingress_regs_hdr_accepted;
  logic                          ingress_regs_in_packet;
  logic                          egress_regs_status_valid;
  ldpc_status_t                  egress_regs_status;
  logic                          egress_regs_out_packet;
  logic                          ctrl_regs_busy;

  // loads and descriptors
  logic                          ingress_appmem_wr_valid;
  logic                          ingress_appmem_wr_bank;
  logic            [  COL_W-1:0] ingress_appmem_wr_col;
  logic            [ WORD_W-1:0] ingress_appmem_wr_data;
  logic                          ingress_ctrl_desc_valid;
  logic                          ctrl_ingress_desc_ready;
  ldpc_desc_t                    ingress_ctrl_desc;
  logic                          egress_ingress_bank_free;

  // graph table
  logic                          ctrl_graph_valid;
  ldpc_graph_job_t               ctrl_graph_job;
  ldpc_edge_t                    ctrl_graph_edge;
  logic                          graph_ctrl_valid;
  ldpc_edge_t                    graph_ctrl_edge;
  logic                          ctrl_graph_deg_bg;
  logic            [LAYER_W-1:0] ctrl_graph_deg_layer;
  logic            [ EDGE_W-1:0] graph_ctrl_deg;

  // edge pipeline
  logic                          ctrl_appmem_early_valid;
  logic                          ctrl_appmem_early_bank;
  logic            [  COL_W-1:0] ctrl_appmem_early_col;
  logic                          ctrl_appmem_rd_valid;
  logic                          ctrl_appmem_rd_bank;
  logic            [  COL_W-1:0] ctrl_appmem_rd_col;
  logic            [ WORD_W-1:0] appmem_shift_rd_data;
  logic                          ctrl_shift_valid;
  logic            [SHIFT_W-1:0] ctrl_shift_delta;
  logic            [    Z_W-1:0] ctrl_shift_z;
  logic                          shift_cnu_valid;
  logic            [ WORD_W-1:0] shift_cnu_data;
  logic                          ctrl_cnu_early_valid;
  ldpc_edge_t                    ctrl_cnu_early_edge;
  logic                          ctrl_cnu_valid;
  ldpc_edge_t                    ctrl_cnu_edge;
  ldpc_ctx_t                     ctrl_cnu_ctx              [2];
  logic                          ctrl_cnu_verdict_valid;
  logic                          ctrl_cnu_verdict_drop;

  // updates
  logic                          cnu_appmem_wr_valid;
  logic                          cnu_appmem_wr_bank;
  logic            [  COL_W-1:0] cnu_appmem_wr_col;
  logic            [ WORD_W-1:0] cnu_appmem_wr_data;
  logic                          cnu_ctrl_write_valid;
  ldpc_write_evt_t               cnu_ctrl_write;
  logic                          cnu_ctrl_layer_valid;
  ldpc_layer_evt_t               cnu_ctrl_layer;

  // job end and read-out
  logic                          ctrl_egress_valid;
  logic                          egress_ctrl_ready;
  ldpc_job_end_t                 ctrl_egress_job;
  logic                          egress_appmem_rd_valid;
  logic                          egress_appmem_rd_bank;
  logic            [  COL_W-1:0] egress_appmem_rd_col;
  logic            [  Z_MAX-1:0] appmem_egress_rd_hard;

  // ===========================================================================
  // Registers
  // ===========================================================================

  dzg_ldpc_regs u_regs (
      .clk                      (aclk),
      .hard_rst_n               (hard_rst_n),
      .reset_regs_datapath_alive(reset_regs_datapath_alive),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .regs_all_soft_reset      (regs_all_soft_reset),
      .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
      .ingress_regs_in_packet   (ingress_regs_in_packet),
      .egress_regs_status_valid (egress_regs_status_valid),
      .egress_regs_status       (egress_regs_status),
      .egress_regs_out_packet   (egress_regs_out_packet),
      .ctrl_regs_busy           (ctrl_regs_busy)
  );

  // ===========================================================================
  // Ingress
  // ===========================================================================

  dzg_ldpc_ingress u_ingress (
      .clk                      (aclk),
      .rst_n                    (rst_n),
      .hard_rst_n               (hard_rst_n),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tlast             (s_axis_tlast),
      .regs_all_soft_reset      (regs_all_soft_reset),
      .ingress_appmem_wr_valid  (ingress_appmem_wr_valid),
      .ingress_appmem_wr_bank   (ingress_appmem_wr_bank),
      .ingress_appmem_wr_col    (ingress_appmem_wr_col),
      .ingress_appmem_wr_data   (ingress_appmem_wr_data),
      .ingress_ctrl_desc_valid  (ingress_ctrl_desc_valid),
      .ctrl_ingress_desc_ready  (ctrl_ingress_desc_ready),
      .ingress_ctrl_desc        (ingress_ctrl_desc),
      .egress_ingress_bank_free (egress_ingress_bank_free),
      .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
      .ingress_regs_in_packet   (ingress_regs_in_packet)
  );

  // ===========================================================================
  // Control and graph table
  // ===========================================================================

  dzg_ldpc_ctrl u_ctrl (
      .clk                    (aclk),
      .rst_n                  (rst_n),
      .ingress_ctrl_desc_valid(ingress_ctrl_desc_valid),
      .ctrl_ingress_desc_ready(ctrl_ingress_desc_ready),
      .ingress_ctrl_desc      (ingress_ctrl_desc),
      .ctrl_graph_valid       (ctrl_graph_valid),
      .ctrl_graph_job         (ctrl_graph_job),
      .ctrl_graph_edge        (ctrl_graph_edge),
      .graph_ctrl_valid       (graph_ctrl_valid),
      .graph_ctrl_edge        (graph_ctrl_edge),
      .ctrl_graph_deg_bg      (ctrl_graph_deg_bg),
      .ctrl_graph_deg_layer   (ctrl_graph_deg_layer),
      .graph_ctrl_deg         (graph_ctrl_deg),
      .ctrl_appmem_early_valid(ctrl_appmem_early_valid),
      .ctrl_appmem_early_bank (ctrl_appmem_early_bank),
      .ctrl_appmem_early_col  (ctrl_appmem_early_col),
      .ctrl_appmem_rd_valid   (ctrl_appmem_rd_valid),
      .ctrl_appmem_rd_bank    (ctrl_appmem_rd_bank),
      .ctrl_appmem_rd_col     (ctrl_appmem_rd_col),
      .ctrl_shift_valid       (ctrl_shift_valid),
      .ctrl_shift_delta       (ctrl_shift_delta),
      .ctrl_shift_z           (ctrl_shift_z),
      .ctrl_cnu_early_valid   (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge    (ctrl_cnu_early_edge),
      .ctrl_cnu_valid         (ctrl_cnu_valid),
      .ctrl_cnu_edge          (ctrl_cnu_edge),
      .ctrl_cnu_ctx           (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid (ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop  (ctrl_cnu_verdict_drop),
      .cnu_ctrl_write_valid   (cnu_ctrl_write_valid),
      .cnu_ctrl_write         (cnu_ctrl_write),
      .cnu_ctrl_layer_valid   (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer         (cnu_ctrl_layer),
      .ctrl_egress_valid      (ctrl_egress_valid),
      .egress_ctrl_ready      (egress_ctrl_ready),
      .ctrl_egress_job        (ctrl_egress_job),
      .ctrl_regs_busy         (ctrl_regs_busy)
  );

  dzg_ldpc_graph u_graph (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .ctrl_graph_valid    (ctrl_graph_valid),
      .ctrl_graph_job      (ctrl_graph_job),
      .ctrl_graph_edge     (ctrl_graph_edge),
      .graph_ctrl_valid    (graph_ctrl_valid),
      .graph_ctrl_edge     (graph_ctrl_edge),
      .ctrl_graph_deg_bg   (ctrl_graph_deg_bg),
      .ctrl_graph_deg_layer(ctrl_graph_deg_layer),
      .graph_ctrl_deg      (graph_ctrl_deg)
  );

  // ===========================================================================
  // APP memory and rotator
  // ===========================================================================

  dzg_ldpc_appmem u_appmem (
      .clk                    (aclk),
      .rst_n                  (rst_n),
      .ingress_appmem_wr_valid(ingress_appmem_wr_valid),
      .ingress_appmem_wr_bank (ingress_appmem_wr_bank),
      .ingress_appmem_wr_col  (ingress_appmem_wr_col),
      .ingress_appmem_wr_data (ingress_appmem_wr_data),
      .ctrl_appmem_early_valid(ctrl_appmem_early_valid),
      .ctrl_appmem_early_bank (ctrl_appmem_early_bank),
      .ctrl_appmem_early_col  (ctrl_appmem_early_col),
      .ctrl_appmem_rd_valid   (ctrl_appmem_rd_valid),
      .ctrl_appmem_rd_bank    (ctrl_appmem_rd_bank),
      .ctrl_appmem_rd_col     (ctrl_appmem_rd_col),
      .appmem_shift_rd_data   (appmem_shift_rd_data),
      .cnu_appmem_wr_valid    (cnu_appmem_wr_valid),
      .cnu_appmem_wr_bank     (cnu_appmem_wr_bank),
      .cnu_appmem_wr_col      (cnu_appmem_wr_col),
      .cnu_appmem_wr_data     (cnu_appmem_wr_data),
      .egress_appmem_rd_valid (egress_appmem_rd_valid),
      .egress_appmem_rd_bank  (egress_appmem_rd_bank),
      .egress_appmem_rd_col   (egress_appmem_rd_col),
      .appmem_egress_rd_hard  (appmem_egress_rd_hard)
  );

  dzg_ldpc_shift #(
      .LANES    (Z_MAX),
      .LANE_BITS(APP_W)
  ) u_shift (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (ctrl_shift_valid),
      .in_delta (ctrl_shift_delta),
      .in_z     (ctrl_shift_z),
      .in_data  (appmem_shift_rd_data),
      .out_valid(shift_cnu_valid),
      .out_data (shift_cnu_data)
  );

  // ===========================================================================
  // Check node update
  // ===========================================================================

  dzg_ldpc_cnu u_cnu (
      .clk                   (aclk),
      .rst_n                 (rst_n),
      .shift_cnu_valid       (shift_cnu_valid),
      .shift_cnu_data        (shift_cnu_data),
      .ctrl_cnu_early_valid  (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge   (ctrl_cnu_early_edge),
      .ctrl_cnu_valid        (ctrl_cnu_valid),
      .ctrl_cnu_edge         (ctrl_cnu_edge),
      .ctrl_cnu_ctx          (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid(ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop (ctrl_cnu_verdict_drop),
      .cnu_appmem_wr_valid   (cnu_appmem_wr_valid),
      .cnu_appmem_wr_bank    (cnu_appmem_wr_bank),
      .cnu_appmem_wr_col     (cnu_appmem_wr_col),
      .cnu_appmem_wr_data    (cnu_appmem_wr_data),
      .cnu_ctrl_write_valid  (cnu_ctrl_write_valid),
      .cnu_ctrl_write        (cnu_ctrl_write),
      .cnu_ctrl_layer_valid  (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer        (cnu_ctrl_layer)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================

  dzg_ldpc_egress u_egress (
      .clk                     (aclk),
      .rst_n                   (rst_n),
      .hard_rst_n              (hard_rst_n),
      .regs_all_soft_reset     (regs_all_soft_reset),
      .ctrl_egress_valid       (ctrl_egress_valid),
      .egress_ctrl_ready       (egress_ctrl_ready),
      .ctrl_egress_job         (ctrl_egress_job),
      .egress_appmem_rd_valid  (egress_appmem_rd_valid),
      .egress_appmem_rd_bank   (egress_appmem_rd_bank),
      .egress_appmem_rd_col    (egress_appmem_rd_col),
      .appmem_egress_rd_hard   (appmem_egress_rd_hard),
      .egress_ingress_bank_free(egress_ingress_bank_free),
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

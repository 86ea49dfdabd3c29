// =============================================================================
// dzg_polar.sv : NR polar list decoder top level
// =============================================================================

module dzg_polar
  import dzg_polar_pkg::*;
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
  logic                                             ingress_regs_hdr_accepted;
  logic                                             ingress_regs_in_packet;
  logic                                             egress_regs_status_valid;
  polar_status_t                                    egress_regs_status;
  logic                                             egress_regs_out_packet;
  logic                                             sched_regs_busy;

  // loads and descriptors
  logic                                             ingress_chmem_wr_valid;
  logic                                             ingress_chmem_wr_bank;
  logic                                             ingress_chmem_wr_half;
  logic            [       HBEAT_W-1:0]             ingress_chmem_wr_beat;
  logic            [BEAT_LLRS*CH_W-1:0]             ingress_chmem_wr_data;
  logic                                             ingress_construct_desc_valid;
  logic                                             construct_ingress_desc_ready;
  polar_desc_t                                      ingress_construct_desc;
  logic                                             ingress_sched_load_valid;
  logic                                             ingress_sched_load_bank;
  logic            [         ERR_W-1:0]             ingress_sched_load_err;
  logic                                             sched_ingress_bank_free_valid;
  logic                                             sched_ingress_bank_free_bank;

  // construction and maps
  logic                                             construct_sched_job_valid;
  logic                                             sched_construct_job_ready;
  polar_desc_t                                      construct_sched_job;
  logic                                             sched_construct_map_free_valid;
  logic            [         MAP_W-1:0]             sched_construct_map_free_index;
  logic            [         MAP_W-1:0]             sched_construct_map_index;
  logic            [        LEAF_W-1:0]             sched_construct_leaf;
  leaf_type_e                                       construct_sched_leaf_type;
  logic            [       STAGE_W-1:0]             sched_construct_node_stage;
  logic            [        LEAF_W-1:0]             sched_construct_node_index;
  logic                                             construct_sched_node_rate0;

  // operations
  logic                                             sched_core_op_valid;
  polar_op_t                                        sched_core_op;
  polar_ctx_t                                       sched_core_ctx;
  logic                                             sched_list_job_start;
  logic                                             sched_list_job_end;
  logic                                             sched_chmem_rd_bank;
  logic            [         ROW_W-1:0]             sched_chmem_rd_row;
  logic            [        P*CH_W-1:0]             chmem_pe_rd_a;
  logic            [        P*CH_W-1:0]             chmem_pe_rd_b;

  // decoder core
  logic            [         L_MAX-1:0][     P-1:0] psum_pe_beta;
  logic                                             list_pe_fork_valid;
  logic            [         L_MAX-1:0][SLOT_W-1:0] list_pe_fork_parent;
  logic            [         L_MAX-1:0][ LLR_W-1:0] pe_list_leaf_llr;
  logic            [         L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen;
  logic                                             list_psum_upd_valid;
  polar_psum_upd_t                                  list_psum_upd;
  logic            [         L_MAX-1:0]             list_psum_upd_bits;
  logic            [         L_MAX-1:0][SLOT_W-1:0] list_psum_upd_parent;

  // traceback and output
  logic                                             sched_egress_token_valid;
  logic                                             egress_sched_token_ready;
  polar_token_t                                     sched_egress_token;
  logic                                             egress_sched_tbuf_free_valid;
  logic            [        TBUF_W-1:0]             egress_sched_tbuf_free_index;
  logic                                             list_egress_tb_wr_valid;
  logic            [        TBUF_W-1:0]             list_egress_tb_wr_buf;
  logic            [           K_W-1:0]             list_egress_tb_wr_row;
  logic            [      TB_ROW_W-1:0]             list_egress_tb_wr_data;
  logic                                             list_egress_result_valid;
  logic            [        TBUF_W-1:0]             list_egress_result_buf;
  polar_result_t                                    list_egress_result;

  // ===========================================================================
  // Registers
  // ===========================================================================

  dzg_polar_regs u_regs (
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
      .sched_regs_busy          (sched_regs_busy)
  );

  // ===========================================================================
  // Ingress and channel banks
  // ===========================================================================

  dzg_polar_ingress u_ingress (
      .clk                          (aclk),
      .rst_n                        (rst_n),
      .hard_rst_n                   (hard_rst_n),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tlast                 (s_axis_tlast),
      .regs_all_soft_reset          (regs_all_soft_reset),
      .ingress_chmem_wr_valid       (ingress_chmem_wr_valid),
      .ingress_chmem_wr_bank        (ingress_chmem_wr_bank),
      .ingress_chmem_wr_half        (ingress_chmem_wr_half),
      .ingress_chmem_wr_beat        (ingress_chmem_wr_beat),
      .ingress_chmem_wr_data        (ingress_chmem_wr_data),
      .ingress_construct_desc_valid (ingress_construct_desc_valid),
      .construct_ingress_desc_ready (construct_ingress_desc_ready),
      .ingress_construct_desc       (ingress_construct_desc),
      .ingress_sched_load_valid     (ingress_sched_load_valid),
      .ingress_sched_load_bank      (ingress_sched_load_bank),
      .ingress_sched_load_err       (ingress_sched_load_err),
      .sched_ingress_bank_free_valid(sched_ingress_bank_free_valid),
      .sched_ingress_bank_free_bank (sched_ingress_bank_free_bank),
      .ingress_regs_hdr_accepted    (ingress_regs_hdr_accepted),
      .ingress_regs_in_packet       (ingress_regs_in_packet)
  );

  dzg_polar_chmem u_chmem (
      .clk                   (aclk),
      .rst_n                 (rst_n),
      .ingress_chmem_wr_valid(ingress_chmem_wr_valid),
      .ingress_chmem_wr_bank (ingress_chmem_wr_bank),
      .ingress_chmem_wr_half (ingress_chmem_wr_half),
      .ingress_chmem_wr_beat (ingress_chmem_wr_beat),
      .ingress_chmem_wr_data (ingress_chmem_wr_data),
      .sched_chmem_rd_bank   (sched_chmem_rd_bank),
      .sched_chmem_rd_row    (sched_chmem_rd_row),
      .chmem_pe_rd_a         (chmem_pe_rd_a),
      .chmem_pe_rd_b         (chmem_pe_rd_b)
  );

  // ===========================================================================
  // Construction and tree walk
  // ===========================================================================

  dzg_polar_construct u_construct (
      .clk                           (aclk),
      .rst_n                         (rst_n),
      .ingress_construct_desc_valid  (ingress_construct_desc_valid),
      .construct_ingress_desc_ready  (construct_ingress_desc_ready),
      .ingress_construct_desc        (ingress_construct_desc),
      .construct_sched_job_valid     (construct_sched_job_valid),
      .sched_construct_job_ready     (sched_construct_job_ready),
      .construct_sched_job           (construct_sched_job),
      .sched_construct_map_free_valid(sched_construct_map_free_valid),
      .sched_construct_map_free_index(sched_construct_map_free_index),
      .sched_construct_map_index     (sched_construct_map_index),
      .sched_construct_leaf          (sched_construct_leaf),
      .construct_sched_leaf_type     (construct_sched_leaf_type),
      .sched_construct_node_stage    (sched_construct_node_stage),
      .sched_construct_node_index    (sched_construct_node_index),
      .construct_sched_node_rate0    (construct_sched_node_rate0)
  );

  dzg_polar_sched u_sched (
      .clk                           (aclk),
      .rst_n                         (rst_n),
      .construct_sched_job_valid     (construct_sched_job_valid),
      .sched_construct_job_ready     (sched_construct_job_ready),
      .construct_sched_job           (construct_sched_job),
      .sched_construct_map_free_valid(sched_construct_map_free_valid),
      .sched_construct_map_free_index(sched_construct_map_free_index),
      .sched_construct_map_index     (sched_construct_map_index),
      .sched_construct_leaf          (sched_construct_leaf),
      .construct_sched_leaf_type     (construct_sched_leaf_type),
      .sched_construct_node_stage    (sched_construct_node_stage),
      .sched_construct_node_index    (sched_construct_node_index),
      .construct_sched_node_rate0    (construct_sched_node_rate0),
      .ingress_sched_load_valid      (ingress_sched_load_valid),
      .ingress_sched_load_bank       (ingress_sched_load_bank),
      .ingress_sched_load_err        (ingress_sched_load_err),
      .sched_ingress_bank_free_valid (sched_ingress_bank_free_valid),
      .sched_ingress_bank_free_bank  (sched_ingress_bank_free_bank),
      .sched_egress_token_valid      (sched_egress_token_valid),
      .egress_sched_token_ready      (egress_sched_token_ready),
      .sched_egress_token            (sched_egress_token),
      .egress_sched_tbuf_free_valid  (egress_sched_tbuf_free_valid),
      .egress_sched_tbuf_free_index  (egress_sched_tbuf_free_index),
      .sched_core_op_valid           (sched_core_op_valid),
      .sched_core_op                 (sched_core_op),
      .sched_core_ctx                (sched_core_ctx),
      .sched_list_job_start          (sched_list_job_start),
      .sched_list_job_end            (sched_list_job_end),
      .sched_chmem_rd_bank           (sched_chmem_rd_bank),
      .sched_chmem_rd_row            (sched_chmem_rd_row),
      .sched_regs_busy               (sched_regs_busy)
  );

  // ===========================================================================
  // Decoder core
  // ===========================================================================

  dzg_polar_pe u_pe (
      .clk                (aclk),
      .rst_n              (rst_n),
      .sched_core_op_valid(sched_core_op_valid),
      .sched_core_op      (sched_core_op),
      .chmem_pe_rd_a      (chmem_pe_rd_a),
      .chmem_pe_rd_b      (chmem_pe_rd_b),
      .psum_pe_beta       (psum_pe_beta),
      .list_pe_fork_valid (list_pe_fork_valid),
      .list_pe_fork_parent(list_pe_fork_parent),
      .pe_list_leaf_llr   (pe_list_leaf_llr),
      .pe_list_rate0_pen  (pe_list_rate0_pen)
  );

  dzg_polar_psum u_psum (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .sched_core_op_valid (sched_core_op_valid),
      .sched_core_op       (sched_core_op),
      .list_psum_upd_valid (list_psum_upd_valid),
      .list_psum_upd       (list_psum_upd),
      .list_psum_upd_bits  (list_psum_upd_bits),
      .list_psum_upd_parent(list_psum_upd_parent),
      .psum_pe_beta        (psum_pe_beta)
  );

  dzg_polar_list u_list (
      .clk                     (aclk),
      .rst_n                   (rst_n),
      .sched_core_op_valid     (sched_core_op_valid),
      .sched_core_op           (sched_core_op),
      .sched_core_ctx          (sched_core_ctx),
      .sched_list_job_start    (sched_list_job_start),
      .sched_list_job_end      (sched_list_job_end),
      .pe_list_leaf_llr        (pe_list_leaf_llr),
      .pe_list_rate0_pen       (pe_list_rate0_pen),
      .list_pe_fork_valid      (list_pe_fork_valid),
      .list_pe_fork_parent     (list_pe_fork_parent),
      .list_psum_upd_valid     (list_psum_upd_valid),
      .list_psum_upd           (list_psum_upd),
      .list_psum_upd_bits      (list_psum_upd_bits),
      .list_psum_upd_parent    (list_psum_upd_parent),
      .list_egress_tb_wr_valid (list_egress_tb_wr_valid),
      .list_egress_tb_wr_buf   (list_egress_tb_wr_buf),
      .list_egress_tb_wr_row   (list_egress_tb_wr_row),
      .list_egress_tb_wr_data  (list_egress_tb_wr_data),
      .list_egress_result_valid(list_egress_result_valid),
      .list_egress_result_buf  (list_egress_result_buf),
      .list_egress_result      (list_egress_result)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================

  dzg_polar_egress u_egress (
      .clk                         (aclk),
      .rst_n                       (rst_n),
      .hard_rst_n                  (hard_rst_n),
      .regs_all_soft_reset         (regs_all_soft_reset),
      .sched_egress_token_valid    (sched_egress_token_valid),
      .egress_sched_token_ready    (egress_sched_token_ready),
      .sched_egress_token          (sched_egress_token),
      .egress_sched_tbuf_free_valid(egress_sched_tbuf_free_valid),
      .egress_sched_tbuf_free_index(egress_sched_tbuf_free_index),
      .list_egress_tb_wr_valid     (list_egress_tb_wr_valid),
      .list_egress_tb_wr_buf       (list_egress_tb_wr_buf),
      .list_egress_tb_wr_row       (list_egress_tb_wr_row),
      .list_egress_tb_wr_data      (list_egress_tb_wr_data),
      .list_egress_result_valid    (list_egress_result_valid),
      .list_egress_result_buf      (list_egress_result_buf),
      .list_egress_result          (list_egress_result),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .m_axis_tuser                (m_axis_tuser),
      .egress_regs_status_valid    (egress_regs_status_valid),
      .egress_regs_status          (egress_regs_status),
      .egress_regs_out_packet      (egress_regs_out_packet)
  );

endmodule

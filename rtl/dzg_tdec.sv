// =============================================================================
// dzg_tdec.sv : LTE turbo decoder top level
// =============================================================================

module dzg_tdec
  import dzg_pkg::*;
(
  input  logic         aclk,
  input  logic         aresetn,

  input  logic         s_axis_tvalid,
  output logic         s_axis_tready,
  input  logic [127:0] s_axis_tdata,
  input  logic         s_axis_tlast,

  output logic         m_axis_tvalid,
  input  logic         m_axis_tready,
  output logic [63:0]  m_axis_tdata,
  output logic         m_axis_tlast,
  output logic         m_axis_tuser,

  input  logic         s_axil_awvalid,
  output logic         s_axil_awready,
  input  logic [11:0]  s_axil_awaddr,
  input  logic [2:0]   s_axil_awprot,
  input  logic         s_axil_wvalid,
  output logic         s_axil_wready,
  input  logic [31:0]  s_axil_wdata,
  input  logic [3:0]   s_axil_wstrb,
  output logic         s_axil_bvalid,
  input  logic         s_axil_bready,
  output logic [1:0]   s_axil_bresp,
  input  logic         s_axil_arvalid,
  output logic         s_axil_arready,
  input  logic [11:0]  s_axil_araddr,
  input  logic [2:0]   s_axil_arprot,
  output logic         s_axil_rvalid,
  input  logic         s_axil_rready,
  output logic [31:0]  s_axil_rdata,
  output logic [1:0]   s_axil_rresp
);

  // hard-bit writes wait in the delay queue for the in-loop CRC verdict
  localparam int HB_LATENCY = 34;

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
  logic [CRC_W-1:0]                    regs_ingress_poly_a;
  logic [CRC_W-1:0]                    regs_ingress_poly_b;
  logic                                ingress_regs_hdr_accepted;
  logic                                ingress_regs_in_packet;
  logic                                egress_regs_status_valid;
  status_t                             egress_regs_status;
  logic                                egress_regs_out_packet;
  logic                                iterctl_regs_busy;

  // ingress to LLR buffer and iterctl
  logic                                llrbuf_ingress_free;
  logic                                llrbuf_ingress_half;
  logic                                ingress_llrbuf_claim;
  logic                                ingress_llrbuf_wr_valid;
  logic                                ingress_llrbuf_wr_half;
  logic [LANE_W-1:0]                   ingress_llrbuf_wr_lane;
  logic [LLR_ADDR_W-1:0]               ingress_llrbuf_wr_addr;
  logic [LLR_WORD_W-1:0]               ingress_llrbuf_wr_data;
  logic                                ingress_llrbuf_tail_valid;
  logic                                ingress_llrbuf_tail_half;
  logic [TAILS-1:0][LLR_W-1:0]         ingress_llrbuf_tails;
  logic                                ingress_iterctl_desc_valid;
  logic                                iterctl_ingress_desc_ready;
  desc_t                               ingress_iterctl_desc;

  // sequencing
  logic                                iterctl_llrbuf_release;
  logic                                iterctl_llrbuf_release_half;
  logic                                iterctl_qpp_setup;
  logic [QPP_W-1:0]                    iterctl_qpp_f1;
  logic [QPP_W-1:0]                    iterctl_qpp_f2;
  logic [K_W-1:0]                      iterctl_qpp_k;
  geom_t                               iterctl_qpp_geom;
  logic                                qpp_iterctl_ready;
  logic                                iterctl_tail_start;
  logic                                iterctl_tail_half;
  logic                                tail_iterctl_ready;
  logic                                iterctl_all_hi_pre;
  hi_cfg_t                             iterctl_all_hi_cfg;
  step_t                               sched_all_step;
  wstep_t                              sched_qpp_wstep;
  logic                                egress_iterctl_hb_free;
  logic                                egress_iterctl_hb_half;
  logic                                iterctl_egress_hb_claim;
  logic                                iterctl_egress_done;
  done_t                               iterctl_egress_job;

  // in-loop CRC and hard-bit delay
  logic                                iterctl_crc_setup;
  logic [CRC_W-1:0]                    iterctl_crc_poly;
  geom_t                               iterctl_crc_geom;
  logic                                iterctl_crc_check;
  logic                                crc_iterctl_verdict;
  logic                                crc_iterctl_pass;
  logic                                iterctl_hbdelay_wr_half;
  logic                                iterctl_hbdelay_wr_d2;
  logic                                iterctl_hbdelay_drop;
  logic                                iterctl_hbdelay_drop_half;
  logic                                hbdelay_egress_wr_valid;
  logic [GROUPS-1:0]                   hbdelay_egress_wr_group_en;
  logic [ROW_W-1:0]                    hbdelay_egress_wr_row;
  ext_word_t [NW-1:0]                  hbdelay_egress_wr_data;
  logic                                hbdelay_egress_wr_half;
  hi_cfg_t                             hbdelay_egress_hi_cfg;

  // datapath
  logic [NW-1:0][LLR_W-1:0]            llrbuf_siso_sys;
  logic [NW-1:0][LLR_W-1:0]            llrbuf_siso_par;
  logic [1:0][TAILS-1:0][LLR_W-1:0]    llrbuf_tail_tails;
  nii_vec_t [1:0]                      tail_siso_beta;
  lanes_t                              qpp_all_rd;
  lanes_t                              qpp_xbar_wr;
  ext_word_t [NW-1:0]                  extmem_xbar_rd_data;
  ext_word_t [NW-1:0]                  xbar_siso_rd_data;
  ext_word_t [NW-1:0]                  siso_xbar_wr_data;
  logic                                xbar_extmem_wr_valid;
  logic [GROUPS-1:0]                   xbar_extmem_wr_group_en;
  logic [ROW_W-1:0]                    xbar_extmem_wr_row;
  ext_word_t [NW-1:0]                  xbar_extmem_wr_data;
  nii_vec_t [NW-1:0]                   nii_siso_rd_data;
  nii_vec_t [NW-1:0]                   siso_nii_wr_data;
  nii_vec_t [NW-1:0]                   siso_next_alpha;
  nii_vec_t [NW-1:0]                   siso_prev_beta;
  logic [NW-1:0]                       siso_iterctl_hard_valid;
  logic [NW-1:0]                       siso_iterctl_hard;
  logic [NW-1:0]                       siso_iterctl_agree;

  // ===========================================================================
  // Register port
  // ===========================================================================

  dzg_regs u_regs (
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
    .regs_ingress_poly_a      (regs_ingress_poly_a),
    .regs_ingress_poly_b      (regs_ingress_poly_b),
    .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
    .ingress_regs_in_packet   (ingress_regs_in_packet),
    .egress_regs_status_valid (egress_regs_status_valid),
    .egress_regs_status       (egress_regs_status),
    .egress_regs_out_packet   (egress_regs_out_packet),
    .iterctl_regs_busy        (iterctl_regs_busy)
  );

  // ===========================================================================
  // Input side
  // ===========================================================================

  dzg_ingress u_ingress (
    .clk                       (aclk),
    .rst_n                     (rst_n),
    .hard_rst_n                (hard_rst_n),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .s_axis_tdata              (s_axis_tdata),
    .s_axis_tlast              (s_axis_tlast),
    .regs_all_soft_reset       (regs_all_soft_reset),
    .regs_ingress_poly_a       (regs_ingress_poly_a),
    .regs_ingress_poly_b       (regs_ingress_poly_b),
    .llrbuf_ingress_free       (llrbuf_ingress_free),
    .llrbuf_ingress_half       (llrbuf_ingress_half),
    .ingress_llrbuf_claim      (ingress_llrbuf_claim),
    .ingress_llrbuf_wr_valid   (ingress_llrbuf_wr_valid),
    .ingress_llrbuf_wr_half    (ingress_llrbuf_wr_half),
    .ingress_llrbuf_wr_lane    (ingress_llrbuf_wr_lane),
    .ingress_llrbuf_wr_addr    (ingress_llrbuf_wr_addr),
    .ingress_llrbuf_wr_data    (ingress_llrbuf_wr_data),
    .ingress_llrbuf_tail_valid (ingress_llrbuf_tail_valid),
    .ingress_llrbuf_tail_half  (ingress_llrbuf_tail_half),
    .ingress_llrbuf_tails      (ingress_llrbuf_tails),
    .ingress_iterctl_desc_valid(ingress_iterctl_desc_valid),
    .iterctl_ingress_desc_ready(iterctl_ingress_desc_ready),
    .ingress_iterctl_desc      (ingress_iterctl_desc),
    .ingress_regs_hdr_accepted (ingress_regs_hdr_accepted),
    .ingress_regs_in_packet    (ingress_regs_in_packet)
  );

  dzg_llrbuf u_llrbuf (
    .clk                        (aclk),
    .rst_n                      (rst_n),
    .llrbuf_ingress_free        (llrbuf_ingress_free),
    .llrbuf_ingress_half        (llrbuf_ingress_half),
    .ingress_llrbuf_claim       (ingress_llrbuf_claim),
    .ingress_llrbuf_wr_valid    (ingress_llrbuf_wr_valid),
    .ingress_llrbuf_wr_half     (ingress_llrbuf_wr_half),
    .ingress_llrbuf_wr_lane     (ingress_llrbuf_wr_lane),
    .ingress_llrbuf_wr_addr     (ingress_llrbuf_wr_addr),
    .ingress_llrbuf_wr_data     (ingress_llrbuf_wr_data),
    .ingress_llrbuf_tail_valid  (ingress_llrbuf_tail_valid),
    .ingress_llrbuf_tail_half   (ingress_llrbuf_tail_half),
    .ingress_llrbuf_tails       (ingress_llrbuf_tails),
    .iterctl_llrbuf_release     (iterctl_llrbuf_release),
    .iterctl_llrbuf_release_half(iterctl_llrbuf_release_half),
    .iterctl_all_hi_pre         (iterctl_all_hi_pre),
    .iterctl_all_hi_cfg         (iterctl_all_hi_cfg),
    .sched_all_step             (sched_all_step),
    .llrbuf_siso_sys            (llrbuf_siso_sys),
    .llrbuf_siso_par            (llrbuf_siso_par),
    .llrbuf_tail_tails          (llrbuf_tail_tails)
  );

  // ===========================================================================
  // Sequencing and addressing
  // ===========================================================================

  dzg_iterctl #(
    .HB_LATENCY(HB_LATENCY)
  ) u_iterctl (
    .clk                        (aclk),
    .rst_n                      (rst_n),
    .ingress_iterctl_desc_valid (ingress_iterctl_desc_valid),
    .iterctl_ingress_desc_ready (iterctl_ingress_desc_ready),
    .ingress_iterctl_desc       (ingress_iterctl_desc),
    .iterctl_llrbuf_release     (iterctl_llrbuf_release),
    .iterctl_llrbuf_release_half(iterctl_llrbuf_release_half),
    .iterctl_qpp_setup          (iterctl_qpp_setup),
    .iterctl_qpp_f1             (iterctl_qpp_f1),
    .iterctl_qpp_f2             (iterctl_qpp_f2),
    .iterctl_qpp_k              (iterctl_qpp_k),
    .iterctl_qpp_geom           (iterctl_qpp_geom),
    .qpp_iterctl_ready          (qpp_iterctl_ready),
    .iterctl_tail_start         (iterctl_tail_start),
    .iterctl_tail_half          (iterctl_tail_half),
    .tail_iterctl_ready         (tail_iterctl_ready),
    .iterctl_all_hi_pre         (iterctl_all_hi_pre),
    .iterctl_all_hi_cfg         (iterctl_all_hi_cfg),
    .sched_all_step             (sched_all_step),
    .sched_qpp_wstep            (sched_qpp_wstep),
    .siso_iterctl_hard_valid    (siso_iterctl_hard_valid),
    .siso_iterctl_agree         (siso_iterctl_agree),
    .iterctl_crc_setup          (iterctl_crc_setup),
    .iterctl_crc_poly           (iterctl_crc_poly),
    .iterctl_crc_geom           (iterctl_crc_geom),
    .iterctl_crc_check          (iterctl_crc_check),
    .crc_iterctl_verdict        (crc_iterctl_verdict),
    .crc_iterctl_pass           (crc_iterctl_pass),
    .iterctl_hbdelay_wr_half    (iterctl_hbdelay_wr_half),
    .iterctl_hbdelay_wr_d2      (iterctl_hbdelay_wr_d2),
    .iterctl_hbdelay_drop       (iterctl_hbdelay_drop),
    .iterctl_hbdelay_drop_half  (iterctl_hbdelay_drop_half),
    .egress_iterctl_hb_free     (egress_iterctl_hb_free),
    .egress_iterctl_hb_half     (egress_iterctl_hb_half),
    .iterctl_egress_hb_claim    (iterctl_egress_hb_claim),
    .iterctl_egress_done        (iterctl_egress_done),
    .iterctl_egress_job         (iterctl_egress_job),
    .iterctl_regs_busy          (iterctl_regs_busy)
  );

  dzg_qpp u_qpp (
    .clk               (aclk),
    .rst_n             (rst_n),
    .iterctl_qpp_setup (iterctl_qpp_setup),
    .iterctl_qpp_f1    (iterctl_qpp_f1),
    .iterctl_qpp_f2    (iterctl_qpp_f2),
    .iterctl_qpp_k     (iterctl_qpp_k),
    .iterctl_qpp_geom  (iterctl_qpp_geom),
    .qpp_iterctl_ready (qpp_iterctl_ready),
    .iterctl_all_hi_pre(iterctl_all_hi_pre),
    .iterctl_all_hi_cfg(iterctl_all_hi_cfg),
    .sched_all_step    (sched_all_step),
    .sched_qpp_wstep   (sched_qpp_wstep),
    .qpp_all_rd        (qpp_all_rd),
    .qpp_xbar_wr       (qpp_xbar_wr)
  );

  dzg_tail u_tail (
    .clk               (aclk),
    .rst_n             (rst_n),
    .iterctl_tail_start(iterctl_tail_start),
    .iterctl_tail_half (iterctl_tail_half),
    .llrbuf_tail_tails (llrbuf_tail_tails),
    .tail_siso_beta    (tail_siso_beta),
    .tail_iterctl_ready(tail_iterctl_ready)
  );

  // ===========================================================================
  // Extrinsic memory and crossbar
  // ===========================================================================

  dzg_extmem u_extmem (
    .clk                    (aclk),
    .rst_n                  (rst_n),
    .qpp_all_rd             (qpp_all_rd),
    .extmem_xbar_rd_data    (extmem_xbar_rd_data),
    .xbar_extmem_wr_valid   (xbar_extmem_wr_valid),
    .xbar_extmem_wr_group_en(xbar_extmem_wr_group_en),
    .xbar_extmem_wr_row     (xbar_extmem_wr_row),
    .xbar_extmem_wr_data    (xbar_extmem_wr_data)
  );

  dzg_xbar u_xbar (
    .clk                    (aclk),
    .rst_n                  (rst_n),
    .qpp_all_rd             (qpp_all_rd),
    .extmem_xbar_rd_data    (extmem_xbar_rd_data),
    .xbar_siso_rd_data      (xbar_siso_rd_data),
    .qpp_xbar_wr            (qpp_xbar_wr),
    .siso_xbar_wr_data      (siso_xbar_wr_data),
    .xbar_extmem_wr_valid   (xbar_extmem_wr_valid),
    .xbar_extmem_wr_group_en(xbar_extmem_wr_group_en),
    .xbar_extmem_wr_row     (xbar_extmem_wr_row),
    .xbar_extmem_wr_data    (xbar_extmem_wr_data)
  );

  // ===========================================================================
  // Workers
  // ===========================================================================

  dzg_nii_store u_nii_store (
    .clk               (aclk),
    .rst_n             (rst_n),
    .iterctl_all_hi_pre(iterctl_all_hi_pre),
    .iterctl_all_hi_cfg(iterctl_all_hi_cfg),
    .sched_all_step    (sched_all_step),
    .nii_siso_rd_data  (nii_siso_rd_data),
    .siso_nii_wr_data  (siso_nii_wr_data)
  );

  // The neighbour chain is closed into a ring. The wrapped values are never
  // used, because worker 0 starts from the known state and worker N - 1 from
  // the tail.
  for (genvar worker = 0; worker < NW; worker++) begin : g_worker
    localparam int PREV = (worker + NW - 1) % NW;
    localparam int NEXT = (worker + 1) % NW;

    dzg_siso #(
      .WORKER(worker)
    ) u_siso (
      .clk                    (aclk),
      .rst_n                  (rst_n),
      .iterctl_all_hi_pre     (iterctl_all_hi_pre),
      .iterctl_all_hi_cfg     (iterctl_all_hi_cfg),
      .sched_all_step         (sched_all_step),
      .xbar_siso_rd_data      (xbar_siso_rd_data[worker]),
      .llrbuf_siso_sys        (llrbuf_siso_sys[worker]),
      .llrbuf_siso_par        (llrbuf_siso_par[worker]),
      .siso_prev_alpha        (siso_next_alpha[PREV]),
      .siso_next_alpha        (siso_next_alpha[worker]),
      .siso_next_beta         (siso_prev_beta[NEXT]),
      .siso_prev_beta         (siso_prev_beta[worker]),
      .tail_siso_beta         (tail_siso_beta),
      .nii_siso_rd_data       (nii_siso_rd_data[worker]),
      .siso_nii_wr_data       (siso_nii_wr_data[worker]),
      .siso_xbar_wr_data      (siso_xbar_wr_data[worker]),
      .siso_iterctl_hard_valid(siso_iterctl_hard_valid[worker]),
      .siso_iterctl_hard      (siso_iterctl_hard[worker]),
      .siso_iterctl_agree     (siso_iterctl_agree[worker])
    );
  end

  // ===========================================================================
  // In-loop CRC and hard-bit delay
  // ===========================================================================

  dzg_crc_loop u_crc_loop (
    .clk                (aclk),
    .rst_n              (rst_n),
    .iterctl_crc_setup  (iterctl_crc_setup),
    .iterctl_crc_poly   (iterctl_crc_poly),
    .iterctl_crc_geom   (iterctl_crc_geom),
    .iterctl_crc_check  (iterctl_crc_check),
    .sched_crc_wstep    (sched_qpp_wstep),
    .siso_crc_hard_valid(siso_iterctl_hard_valid),
    .siso_crc_hard      (siso_iterctl_hard),
    .crc_iterctl_verdict(crc_iterctl_verdict),
    .crc_iterctl_pass   (crc_iterctl_pass)
  );

  dzg_hb_delay #(
    .LATENCY(HB_LATENCY)
  ) u_hb_delay (
    .clk                       (aclk),
    .rst_n                     (rst_n),
    .xbar_hbdelay_wr_valid     (xbar_extmem_wr_valid),
    .xbar_hbdelay_wr_group_en  (xbar_extmem_wr_group_en),
    .xbar_hbdelay_wr_row       (xbar_extmem_wr_row),
    .xbar_hbdelay_wr_data      (xbar_extmem_wr_data),
    .iterctl_hbdelay_wr_half   (iterctl_hbdelay_wr_half),
    .iterctl_hbdelay_wr_d2     (iterctl_hbdelay_wr_d2),
    .iterctl_hbdelay_drop      (iterctl_hbdelay_drop),
    .iterctl_hbdelay_drop_half (iterctl_hbdelay_drop_half),
    .hbdelay_egress_wr_valid   (hbdelay_egress_wr_valid),
    .hbdelay_egress_wr_group_en(hbdelay_egress_wr_group_en),
    .hbdelay_egress_wr_row     (hbdelay_egress_wr_row),
    .hbdelay_egress_wr_data    (hbdelay_egress_wr_data),
    .hbdelay_egress_wr_half    (hbdelay_egress_wr_half)
  );

  // Egress takes the hard-bit half from the configuration, so the delayed
  // half replaces it there
  always_comb begin
    hbdelay_egress_hi_cfg         = iterctl_all_hi_cfg;
    hbdelay_egress_hi_cfg.hb_half = hbdelay_egress_wr_half;
  end

  // ===========================================================================
  // Output side
  // ===========================================================================

  dzg_egress u_egress (
    .clk                    (aclk),
    .rst_n                  (rst_n),
    .hard_rst_n             (hard_rst_n),
    .m_axis_tvalid          (m_axis_tvalid),
    .m_axis_tready          (m_axis_tready),
    .m_axis_tdata           (m_axis_tdata),
    .m_axis_tlast           (m_axis_tlast),
    .m_axis_tuser           (m_axis_tuser),
    .regs_all_soft_reset    (regs_all_soft_reset),
    .xbar_extmem_wr_valid   (hbdelay_egress_wr_valid),
    .xbar_extmem_wr_group_en(hbdelay_egress_wr_group_en),
    .xbar_extmem_wr_row     (hbdelay_egress_wr_row),
    .xbar_extmem_wr_data    (hbdelay_egress_wr_data),
    .iterctl_all_hi_cfg     (hbdelay_egress_hi_cfg),
    .egress_iterctl_hb_free (egress_iterctl_hb_free),
    .egress_iterctl_hb_half (egress_iterctl_hb_half),
    .iterctl_egress_hb_claim(iterctl_egress_hb_claim),
    .iterctl_egress_done    (iterctl_egress_done),
    .iterctl_egress_job     (iterctl_egress_job),
    .egress_regs_status_valid(egress_regs_status_valid),
    .egress_regs_status     (egress_regs_status),
    .egress_regs_out_packet (egress_regs_out_packet)
  );

endmodule

// =============================================================================
// dzg_cover.sv : functional cover points of the turbo decoder
// =============================================================================

module dzg_tdec_cover
  import dzg_pkg::*;
(
    input logic    aclk,
    input logic    hard_rst_n,
    input logic    rst_n,
    input logic    regs_all_soft_reset,
    input logic    s_axis_tvalid,
    input logic    s_axis_tready,
    input logic    s_axis_tlast,
    input logic    m_axis_tvalid,
    input logic    m_axis_tready,
    input logic    m_axis_tlast,
    input logic    m_axis_tuser,
    input logic    ingress_regs_in_packet,
    input logic    egress_regs_out_packet,
    input logic    ingress_iterctl_desc_valid,
    input logic    iterctl_ingress_desc_ready,
    input desc_t   ingress_iterctl_desc,
    input logic    llrbuf_ingress_free,
    input logic    egress_iterctl_hb_free,
    input logic    iterctl_qpp_setup,
    input geom_t   iterctl_qpp_geom,
    input logic    iterctl_regs_busy,
    input logic    egress_regs_status_valid,
    input status_t egress_regs_status
);

  logic  desc_accept;
  logic  desc_good;
  logic  status_good;
  desc_t desc;

  assign desc_accept = ingress_iterctl_desc_valid && iterctl_ingress_desc_ready;
  assign desc        = ingress_iterctl_desc;
  assign desc_good   = desc_accept && (desc.err == ERR_NONE);
  assign status_good = egress_regs_status_valid && (egress_regs_status.err == ERR_NONE);

  // ===========================================================================
  // Job settings
  // ===========================================================================

  c_alg_log_map :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.alg == ALG_LOG_MAP));
  c_alg_max_log :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.alg == ALG_MAX_LOG));

  c_stop_off :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.stop_mode == STOP_OFF));
  c_stop_crc :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.stop_mode == STOP_CRC));
  c_stop_agree :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.stop_mode == STOP_AGREE));
  c_stop_crc_agree :
  cover property (@(posedge aclk) disable iff (!rst_n)
    desc_good && (desc.stop_mode == STOP_CRC_AGREE));

  c_crc_none :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_SEL_NONE));
  c_crc_a :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_SEL_A));
  c_crc_b :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_SEL_B));

  c_k_min :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.k == K_W'(K_MIN)));
  c_k_max :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.k == K_W'(K_MAX)));
  c_fill_max :
  cover property (@(posedge aclk) disable iff (!rst_n)
    desc_good && (desc.fill == FILL_W'(FILL_MAX)));
  c_iter_one :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.max_iter == ITER_W'(1)));

  // worker counts, the larger ones only where the build has them
  c_workers_1 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(0)));
  c_workers_2 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(1)));
  c_workers_4 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(2)));
  if (NW >= 8) begin : g_workers_8
    c_workers_8 :
    cover property (@(posedge aclk) disable iff (!rst_n)
      iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(3)));
  end
  if (NW >= 16) begin : g_workers_16
    c_workers_16 :
    cover property (@(posedge aclk) disable iff (!rst_n)
      iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(4)));
  end
  if (NW >= 32) begin : g_workers_32
    c_workers_32 :
    cover property (@(posedge aclk) disable iff (!rst_n)
      iterctl_qpp_setup && (iterctl_qpp_geom.n_log2 == NLOG_W'(5)));
  end

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  c_crc_pass :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && egress_regs_status.crc_checked && egress_regs_status.crc_pass);
  c_crc_fail :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && egress_regs_status.crc_checked && !egress_regs_status.crc_pass);
  c_first_half :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && (egress_regs_status.halves == HALF_W'(1)));
  c_agree_early :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && (egress_regs_status.halves == HALF_W'(2)));
  c_halves_max :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && (egress_regs_status.halves == HALF_W'(30)));

  // rejection codes, aborted jobs included
  c_err_k :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_K));
  c_err_filler :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_FILLER));
  c_err_f1 :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_F1));
  c_err_f2 :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_F2));
  c_err_iter :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_ITER));
  c_err_crc_sel :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_CRC_SEL));
  c_err_stop :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_STOP));
  c_err_reserved :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_RESERVED));
  c_err_short :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_SHORT));
  c_err_long :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_LONG));
  c_err_aborted :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_ABORTED));

  // ===========================================================================
  // Flow control
  // ===========================================================================

  c_input_stall :
  cover property (@(posedge aclk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready && ingress_regs_in_packet);
  c_input_back_to_back :
  cover property (@(posedge aclk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready && s_axis_tlast ##1 s_axis_tvalid && s_axis_tready);
  c_output_stall :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) m_axis_tvalid && !m_axis_tready);
  c_output_status :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tlast && m_axis_tuser);
  c_llrbuf_full :
  cover property (@(posedge aclk) disable iff (!rst_n) !llrbuf_ingress_free && iterctl_regs_busy);
  c_hard_bits_full :
  cover property (@(posedge aclk) disable iff (!rst_n)
    !egress_iterctl_hb_free && iterctl_regs_busy);
  c_desc_wait :
  cover property (@(posedge aclk) disable iff (!rst_n)
    ingress_iterctl_desc_valid && !iterctl_ingress_desc_ready);

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  c_soft_reset_in_input :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    regs_all_soft_reset && ingress_regs_in_packet);
  c_soft_reset_in_output :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    regs_all_soft_reset && egress_regs_out_packet);
  // the decoder is held in reset one cycle after the request, so busy is seen first
  c_soft_reset_busy :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    iterctl_regs_busy && !regs_all_soft_reset ##1 regs_all_soft_reset);

endmodule

bind dzg_tdec dzg_tdec_cover u_tdec_cover (.*);

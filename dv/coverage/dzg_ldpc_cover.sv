// =============================================================================
// dzg_ldpc_cover.sv : functional cover points of the LDPC decoder
// =============================================================================

module dzg_ldpc_cover
  import dzg_ldpc_pkg::*;
(
    input logic         aclk,
    input logic         hard_rst_n,
    input logic         rst_n,
    input logic         regs_all_soft_reset,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tlast,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic         m_axis_tuser,
    input logic         ingress_regs_in_packet,
    input logic         egress_regs_out_packet,
    input logic         ingress_ctrl_desc_valid,
    input logic         ctrl_ingress_desc_ready,
    input ldpc_desc_t   ingress_ctrl_desc,
    input logic         ctrl_regs_busy,
    input logic         egress_regs_status_valid,
    input ldpc_status_t egress_regs_status,

    // job slots and hard-bit halves, connected by the bind
    input logic [1:0]             job_handoff,
    input logic [1:0]             job_stop,
    input logic [1:0][ITER_W-1:0] job_max_iter,
    input logic [1:0][ITER_W-1:0] job_iterations,
    input logic [1:0]             job_converged,
    input logic [1:0]             egress_halves_full
);

  logic       desc_accept;
  logic       desc_good;
  logic       status_good;
  ldpc_desc_t desc;
  logic [1:0] stop_early;

  assign desc_accept = ingress_ctrl_desc_valid && ctrl_ingress_desc_ready;
  assign desc        = ingress_ctrl_desc;
  assign desc_good   = desc_accept && (desc.err == ERR_NONE);
  assign status_good = egress_regs_status_valid && (egress_regs_status.err == ERR_NONE);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      stop_early[b] = job_handoff[b] && job_stop[b] && job_converged[b]
                      && (job_iterations[b] < job_max_iter[b]);
    end
  end

  // ===========================================================================
  // Job settings
  // ===========================================================================

  c_bg1 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && !desc.bg);
  c_bg2 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && desc.bg);

  c_crc_none :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_NONE));
  c_crc_24a :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_24A));
  c_crc_24b :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_24B));
  c_crc_16 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.crc_sel == CRC_16));

  c_stop_off :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && !desc.stop);
  c_stop_syndrome :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && desc.stop);

  c_z_below_16 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.z < Z_W'(16)));
  c_z_64_up :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.z >= Z_W'(64)));
  c_z_max :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.z == Z_W'(Z_MAX)));

  c_m_min :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.m == LAYER_W'(M_MIN)));
  c_m_max_bg1 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    desc_good && !desc.bg && (desc.m == LAYER_W'(M_MAX_BG1)));
  c_m_max_bg2 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    desc_good && desc.bg && (desc.m == LAYER_W'(M_MAX_BG2)));

  c_iter_one :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.max_iter == ITER_W'(1)));
  c_iter_max :
  cover property (@(posedge aclk) disable iff (!rst_n)
    desc_good && (desc.max_iter == ITER_W'(ITER_MAX)));

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  c_crc_pass :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && egress_regs_status.crc_checked && egress_regs_status.crc_pass);
  c_crc_fail :
  cover property (@(posedge aclk) disable iff (!rst_n)
    status_good && egress_regs_status.crc_checked && !egress_regs_status.crc_pass);
  c_converged :
  cover property (@(posedge aclk) disable iff (!rst_n) status_good && egress_regs_status.converged);
  c_not_converged :
  cover property (@(posedge aclk) disable iff (!rst_n) status_good && !egress_regs_status.converged);

  // syndrome stop before max_iter
  c_early_stop_iter_1 :
  cover property (@(posedge aclk) disable iff (!rst_n)
    (stop_early[0] && (job_iterations[0] == ITER_W'(1)))
    || (stop_early[1] && (job_iterations[1] == ITER_W'(1))));
  c_early_stop_later :
  cover property (@(posedge aclk) disable iff (!rst_n)
    (stop_early[0] && (job_iterations[0] > ITER_W'(1)))
    || (stop_early[1] && (job_iterations[1] > ITER_W'(1))));

  // error codes, aborted jobs included
  c_err_z :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_Z));
  c_err_m :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_M));
  c_err_filler :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_FILLER));
  c_err_iter :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_ITER));
  c_err_alpha :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_ALPHA));
  c_err_beta :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_BETA));
  c_err_crc :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (egress_regs_status.err == ERR_CRC));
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
  c_halves_full :
  cover property (@(posedge aclk) disable iff (!rst_n) (egress_halves_full == 2'b11));
  c_desc_wait :
  cover property (@(posedge aclk) disable iff (!rst_n)
    ingress_ctrl_desc_valid && !ctrl_ingress_desc_ready);

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  c_soft_reset_in_input :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    regs_all_soft_reset && ingress_regs_in_packet);
  c_soft_reset_in_output :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    regs_all_soft_reset && egress_regs_out_packet);
  c_soft_reset_busy :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    ctrl_regs_busy && !regs_all_soft_reset ##1 regs_all_soft_reset);
  // the datapath is in reset and a beat waits on the output
  c_output_held_in_reset :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    !rst_n && m_axis_tvalid && !m_axis_tready);

endmodule

bind dzg_ldpc dzg_ldpc_cover u_ldpc_cover (
    .*,
    .job_handoff       (u_ctrl.u_job.slot_handoff),
    .job_stop          (u_ctrl.u_job.slot_stop_q),
    .job_max_iter      (u_ctrl.u_job.slot_max_iter_q),
    .job_iterations    (u_ctrl.u_job.verdict_iter_q),
    .job_converged     (u_ctrl.u_job.verdict_pass_q),
    .egress_halves_full(u_egress.read_pack_full)
);

// =============================================================================
// Edge issue, bound into ctrl so that its unit tests count as well
// =============================================================================

module dzg_ldpc_issue_cover
  import dzg_ldpc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            issue_e0,
    input ldpc_edge_t      head_edge_q,
    input logic            head_valid_q,
    input logic            head_pending_q,
    input logic            edges_full_q,
    input logic            layers_full_q,
    input logic      [1:0] issue_job_idle,
    input logic            verdict_valid,
    input logic            spec_started,
    input logic            pulse_fire,
    input logic            pulse_drop_q
);

  c_scoreboard_stall :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid_q && head_pending_q);
  c_edge_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !head_pending_q && edges_full_q);
  c_layer_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !head_pending_q && head_edge_q.last && layers_full_q);

  // an edge of one bank issues while the other bank still has writes pending
  c_job_overlap :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_e0 && !issue_job_idle[!head_edge_q.bank]);

  // ===========================================================================
  // Speculative layer
  // ===========================================================================

  // A verdict before the speculative layer's first edge issues does not occur:
  // the last write of an iteration releases that edge in the cycle before the
  // verdict is registered, so only this order is covered.
  c_verdict_after_spec :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_valid && spec_started);
  c_spec_committed :
  cover property (@(posedge clk) disable iff (!rst_n) pulse_fire && !pulse_drop_q);
  c_spec_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) pulse_fire && pulse_drop_q);

endmodule

bind dzg_ldpc_ctrl_issue dzg_ldpc_issue_cover u_issue_cover (.*);

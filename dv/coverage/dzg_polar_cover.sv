// =============================================================================
// dzg_polar_cover.sv : functional cover points of the polar decoder
// =============================================================================

module dzg_polar_cover
  import dzg_polar_pkg::*;
(
    input logic          aclk,
    input logic          hard_rst_n,
    input logic          rst_n,
    input logic          m_axis_tvalid,
    input logic          m_axis_tready,
    input logic          m_axis_tuser,
    input logic          ingress_regs_in_packet,
    input logic          egress_regs_out_packet,
    input logic          sched_regs_busy,
    input logic          ingress_construct_desc_valid,
    input logic          construct_ingress_desc_ready,
    input polar_desc_t   ingress_construct_desc,
    input logic          egress_regs_status_valid,
    input polar_status_t egress_regs_status,

    // unit state, connected by the bind
    input logic [      1:0] walk_state,
    input logic             head_loaded,
    input logic [ERR_W-1:0] head_load_err,
    input logic [TBUFS-1:0] tbuf_busy,
    input logic [ MAPS-1:0] map_owned,
    input logic             construct_busy,
    input logic [$clog2(JOBQ_DEPTH):0] jobq_count,
    input logic [      1:0] trace_state
);

  // walk states of the scheduler
  localparam logic [1:0] WalkRun  = 2'd1;
  localparam logic [1:0] WalkEnd1 = 2'd2;
  localparam logic [1:0] WalkEnd2 = 2'd3;

  logic          desc_good;
  polar_desc_t   desc;
  logic          status_good;
  polar_status_t status;

  assign desc        = ingress_construct_desc;
  assign desc_good   = ingress_construct_desc_valid && construct_ingress_desc_ready && (desc.err == ERR_NONE);
  assign status      = egress_regs_status;
  assign status_good = egress_regs_status_valid && (status.err == ERR_NONE) && !status.aborted;

  // ===========================================================================
  // Codes
  // ===========================================================================

  c_mode_repeat :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.mode == RM_REPEAT));
  c_mode_puncture :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.mode == RM_PUNCT));
  c_mode_shorten :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.mode == RM_SHORTEN));

  c_crc6_wm0 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && !desc.crc11 && !desc.pc_wm);
  c_crc6_wm1 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && !desc.crc11 && desc.pc_wm);
  c_crc11 :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && desc.crc11);

  c_n_min :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.n_log == NLOG_W'(N_MIN_LOG)));
  c_n_max :
  cover property (@(posedge aclk) disable iff (!rst_n) desc_good && (desc.n_log == NLOG_W'(NMAX_LOG)));

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  c_crc_pass :
  cover property (@(posedge aclk) disable iff (!rst_n) status_good && status.crc_pass);
  c_crc_fail :
  cover property (@(posedge aclk) disable iff (!rst_n) status_good && !status.crc_pass);
  c_rank_above_0 :
  cover property (@(posedge aclk) disable iff (!rst_n) status_good && status.crc_pass && (status.rank != '0));

  // error codes, aborted jobs included
  c_err_a :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) egress_regs_status_valid && (status.err == ERR_A));
  c_err_e :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) egress_regs_status_valid && (status.err == ERR_E));
  c_err_list :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) egress_regs_status_valid && (status.err == ERR_LIST));
  c_err_reserved :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (status.err == ERR_RESERVED));
  c_err_short :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) egress_regs_status_valid && (status.err == ERR_SHORT));
  c_err_long :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) egress_regs_status_valid && (status.err == ERR_LONG));
  c_err_aborted :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    egress_regs_status_valid && (status.err == ERR_ABORTED) && status.aborted);

  // ===========================================================================
  // Buffers
  // ===========================================================================

  c_maps_all_used :
  cover property (@(posedge aclk) disable iff (!rst_n) map_owned == '1);
  c_tbufs_all_used :
  cover property (@(posedge aclk) disable iff (!rst_n) tbuf_busy == '1);

  // the next job's load has ended while the current one decodes
  c_banks_loaded_in_decode :
  cover property (@(posedge aclk) disable iff (!rst_n)
    (walk_state == WalkRun) && head_loaded && (head_load_err == ERR_NONE));

  c_token_queue_full :
  cover property (@(posedge aclk) disable iff (!rst_n) jobq_count == ($clog2(JOBQ_DEPTH) + 1)'(JOBQ_DEPTH));

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  // The datapath reset falls in the cycle of the CTRL write, so the state is
  // the one sampled at the edge before.
  c_soft_reset_idle :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    rst_n && !sched_regs_busy && !ingress_regs_in_packet && !egress_regs_out_packet ##1 !rst_n);
  c_soft_reset_input :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) rst_n && ingress_regs_in_packet ##1 !rst_n);
  c_soft_reset_construct :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) rst_n && construct_busy ##1 !rst_n);
  c_soft_reset_decode :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) rst_n && (walk_state == WalkRun) ##1 !rst_n);
  c_soft_reset_job_end :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    rst_n && ((walk_state == WalkEnd1) || (walk_state == WalkEnd2)) ##1 !rst_n);
  c_soft_reset_trace :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) rst_n && (trace_state != '0) ##1 !rst_n);
  c_soft_reset_output :
  cover property (@(posedge aclk) disable iff (!hard_rst_n) rst_n && egress_regs_out_packet ##1 !rst_n);

  c_soft_reset_held_payload :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    rst_n && m_axis_tvalid && !m_axis_tready && !m_axis_tuser ##1 !rst_n);
  c_soft_reset_held_status :
  cover property (@(posedge aclk) disable iff (!hard_rst_n)
    rst_n && m_axis_tvalid && !m_axis_tready && m_axis_tuser ##1 !rst_n);

endmodule

bind dzg_polar dzg_polar_cover u_polar_cover (
    .*,
    .walk_state    (u_sched.walk_state_q),
    .head_loaded   (u_sched.head_loaded),
    .head_load_err (u_sched.head_load_err),
    .tbuf_busy     (u_sched.tbuf_busy_q),
    .map_owned     (u_construct.map_owned_q),
    .construct_busy(u_construct.busy_q),
    .jobq_count    (u_egress.jobq_count_q),
    .trace_state   (u_egress.u_trace.state_q)
);

// =============================================================================
// Paths, bound into list so that its unit tests count as well
// =============================================================================

module dzg_polar_list_cover
  import dzg_polar_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sched_core_op_valid,
    input polar_op_t                         sched_core_op,
    input polar_ctx_t                        sched_core_ctx,
    input logic                              sched_list_job_start,
    input logic                              sched_list_job_end,
    input logic                              info_e1,
    input logic                              commit_e2,
    input logic      [L_MAX-1:0][ PM_W-1:0]  pm_q,
    input logic      [L_MAX-1:0]             active_q,
    input logic      [L_MAX-1:0]             commit_active_e2,
    input logic      [L_MAX-1:0][SLOT_W-1:0] commit_parent_e2,
    input logic      [L_MAX-1:0]             rank_hard,
    input logic      [L_MAX-1:0][MAG_W-1:0]  rank_mag,
    input logic      [2*L_MAX-1:0]           rank_survive
);

  logic                 op_rate0_last;
  logic [2*L_MAX-1:0][PM_W-1:0] cand_metric;
  logic [2*L_MAX-1:0]   cand_valid;
  logic                 tie_at_cut;
  logic                 slot_reused;

  assign op_rate0_last = sched_core_op_valid && (sched_core_op.kind == OP_RATE0) && sched_core_op.last;

  // candidate 2l + u keeps PM_l when u is the hard decision
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      cand_metric[2*l]   = pm_q[l] + (rank_hard[l] ? PM_W'(rank_mag[l]) : '0);
      cand_metric[2*l+1] = pm_q[l] + (rank_hard[l] ? '0 : PM_W'(rank_mag[l]));
      cand_valid[2*l]    = active_q[l];
      cand_valid[2*l+1]  = active_q[l];
    end
  end

  // two candidates of equal metric on either side of the survivor cut
  always_comb begin
    tie_at_cut = 1'b0;
    for (int c = 0; c < 2 * L_MAX; c++) begin
      for (int d = 0; d < 2 * L_MAX; d++) begin
        if (cand_valid[c] && cand_valid[d] && (cand_metric[c] == cand_metric[d])
            && rank_survive[c] && !rank_survive[d]) begin
          tie_at_cut = 1'b1;
        end
      end
    end
  end

  // a killed path's slot taken by another path's child
  always_comb begin
    slot_reused = 1'b0;
    for (int l = 0; l < L_MAX; l++) begin
      if (active_q[l] && commit_active_e2[l] && (commit_parent_e2[l] != SLOT_W'(l))) slot_reused = 1'b1;
    end
  end

  // ===========================================================================
  // List sizes
  // ===========================================================================

  c_list_1 :
  cover property (@(posedge clk) disable iff (!rst_n) sched_list_job_start && (sched_core_ctx.list_log == 2'd0));
  c_list_2 :
  cover property (@(posedge clk) disable iff (!rst_n) sched_list_job_start && (sched_core_ctx.list_log == 2'd1));
  c_list_4 :
  cover property (@(posedge clk) disable iff (!rst_n) sched_list_job_start && (sched_core_ctx.list_log == 2'd2));
  c_list_8 :
  cover property (@(posedge clk) disable iff (!rst_n) sched_list_job_start && (sched_core_ctx.list_log == 2'd3));

  // ===========================================================================
  // Selection and forks
  // ===========================================================================

  c_candidate_tie :
  cover property (@(posedge clk) disable iff (!rst_n) info_e1 && tie_at_cut);
  c_fork_reuses_slot :
  cover property (@(posedge clk) disable iff (!rst_n) commit_e2 && slot_reused);

  // ===========================================================================
  // Walk
  // ===========================================================================

  c_pc_leaf :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_core_op_valid && (sched_core_op.kind == OP_LEAF) && (sched_core_op.ltype == LEAF_PC));

  // A node of 512 leaves in a 1,024-leaf code always holds an information
  // bit, so the largest rate-0 stage is 8.
  c_rate0_stage1 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(1)));
  c_rate0_stage2 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(2)));
  c_rate0_stage3 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(3)));
  c_rate0_stage4 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(4)));
  c_rate0_stage5 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(5)));
  c_rate0_stage6 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(6)));
  c_rate0_stage7 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(7)));
  c_rate0_stage8 :
  cover property (@(posedge clk) disable iff (!rst_n) op_rate0_last && (sched_core_op.stage == STAGE_W'(8)));

  // A leaf never follows a rate-0 node at once, so only these two follow it.
  c_rate0_then_rate0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    op_rate0_last ##1 sched_core_op_valid && (sched_core_op.kind == OP_RATE0));
  c_rate0_then_stage :
  cover property (@(posedge clk) disable iff (!rst_n)
    op_rate0_last ##1 sched_core_op_valid && (sched_core_op.kind == OP_STAGE));

  // the next job resets the paths as the choice takes them
  c_start_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) sched_list_job_start && sched_list_job_end);

endmodule

bind dzg_polar_list dzg_polar_list_cover u_list_cover (
    .*,
    .rank_hard   (u_select.u_rank.rank_select_hard),
    .rank_mag    (u_select.u_rank.rank_select_mag),
    .rank_survive(u_select.u_rank.rank_select_survive)
);

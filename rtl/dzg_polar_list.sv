// =============================================================================
// dzg_polar_list.sv : path metrics, list selection and traceback rows
// =============================================================================

module dzg_polar_list
  import dzg_polar_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       sched_core_op_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  polar_op_t                                  sched_core_op,
    input  polar_ctx_t                                 sched_core_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       sched_list_job_start,
    input  logic                                       sched_list_job_end,
    input  logic            [   L_MAX-1:0][ LLR_W-1:0] pe_list_leaf_llr,
    input  logic            [   L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen,
    output logic                                       list_pe_fork_valid,
    output logic            [   L_MAX-1:0][SLOT_W-1:0] list_pe_fork_parent,
    output logic                                       list_psum_upd_valid,
    output polar_psum_upd_t                            list_psum_upd,
    output logic            [   L_MAX-1:0]             list_psum_upd_bits,
    output logic            [   L_MAX-1:0][SLOT_W-1:0] list_psum_upd_parent,
    output logic                                       list_egress_tb_wr_valid,
    output logic            [  TBUF_W-1:0]             list_egress_tb_wr_buf,
    output logic            [     K_W-1:0]             list_egress_tb_wr_row,
    output logic            [TB_ROW_W-1:0]             list_egress_tb_wr_data,
    output logic                                       list_egress_result_valid,
    output logic            [  TBUF_W-1:0]             list_egress_result_buf,
    output polar_result_t                              list_egress_result
);

  localparam int Pairs = (L_MAX > 1) ? L_MAX * (L_MAX - 1) / 2 : 1;

  // ===========================================================================
  // Job context
  // ===========================================================================

  logic [LLOG_W-1:0] job_list_log_q;
  logic              job_crc11_q;
  logic [TBUF_W-1:0] job_tbuf_q;
  logic [ L_MAX-1:0] job_slots_q;
  logic [ L_MAX-1:0] job_slots_next;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      job_slots_next[l] = (l >> sched_core_ctx.list_log) == 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_list_log_q <= '0;
      job_crc11_q    <= 1'b0;
      job_tbuf_q     <= '0;
      job_slots_q    <= L_MAX'(1);
    end else if (sched_list_job_start) begin
      job_list_log_q <= sched_core_ctx.list_log;
      job_crc11_q    <= sched_core_ctx.crc11;
      job_tbuf_q     <= sched_core_ctx.tbuf;
      job_slots_q    <= job_slots_next;
    end
  end

  // ===========================================================================
  // Operation at issue
  // ===========================================================================

  logic             op_leaf;
  logic             op_known_leaf;
  logic             op_pc_leaf;
  logic             op_info_leaf;
  logic             op_rate0;
  logic             op_rate0_last;
  logic [ PC_W-1:0] op_pc_turns;
  logic [L_MAX-1:0] op_known_bits;

  assign op_leaf       = sched_core_op_valid && sched_core_op.kind == OP_LEAF;
  assign op_info_leaf  = op_leaf && sched_core_op.ltype == LEAF_INFO;
  assign op_pc_leaf    = op_leaf && sched_core_op.ltype == LEAF_PC;
  assign op_known_leaf = op_leaf && !op_info_leaf;
  assign op_rate0      = sched_core_op_valid && sched_core_op.kind == OP_RATE0;
  assign op_rate0_last = op_rate0 && sched_core_op.last;

  // Rotations of the PC register, one-hot: one at a leaf, 2^s mod 5 at a
  // rate-0 node, whose residues repeat 1, 2, 4, 3 with the stage
  always_comb begin
    op_pc_turns = '0;
    if (op_known_leaf) begin
      op_pc_turns[1] = 1'b1;
    end else if (op_rate0_last) begin
      case (sched_core_op.stage[1:0])
        2'd0:    op_pc_turns[1] = 1'b1;
        2'd1:    op_pc_turns[2] = 1'b1;
        2'd2:    op_pc_turns[4] = 1'b1;
        default: op_pc_turns[3] = 1'b1;
      endcase
    end else begin
      op_pc_turns[0] = 1'b1;
    end
  end

  // ===========================================================================
  // Path registers
  // ===========================================================================

  logic [ L_MAX-1:0][ PM_W-1:0] pm_q;
  logic [ L_MAX-1:0][CRC_W-1:0] crc_q;
  logic [ L_MAX-1:0][ PC_W-1:0] pc_q;
  logic [ L_MAX-1:0]            active_q;
  logic [   K_W-1:0]            info_count_q;

  logic [ L_MAX-1:0][ PC_W-1:0] pc_turned;
  logic [ L_MAX-1:0][ PM_W-1:0] pm_next;
  logic [ L_MAX-1:0][CRC_W-1:0] crc_next;
  logic [ L_MAX-1:0][ PC_W-1:0] pc_next;
  logic [ L_MAX-1:0]            pm_en;
  logic                         crc_en;
  logic                         pc_en;
  logic [ L_MAX-1:0]            active_next;

  // ===========================================================================
  // E1 and E2 of known leaves, rate-0 rows and information leaves
  // ===========================================================================

  logic                         known_e1;
  logic [ L_MAX-1:0]            known_bits_e1;
  logic                         rate0_e1;
  logic                         rate0_e2;
  logic                         info_e1;
  logic [LEAF_W-1:0]            info_leaf_e1;
  logic [LEAF_W-1:0]            info_leaf_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_e1 <= 1'b0;
      rate0_e1 <= 1'b0;
      rate0_e2 <= 1'b0;
      info_e1  <= 1'b0;
    end else begin
      known_e1 <= op_known_leaf;
      rate0_e1 <= op_rate0;
      rate0_e2 <= rate0_e1;
      info_e1  <= op_info_leaf;
    end
  end

  always_ff @(posedge clk) begin
    if (op_known_leaf) begin
      known_bits_e1 <= op_known_bits;
    end
    if (op_info_leaf) begin
      info_leaf_e1 <= sched_core_op.leaf;
    end
    if (info_e1) begin
      info_leaf_e2 <= info_leaf_e1;
    end
  end

  // ===========================================================================
  // Selection (E1) and commit (E2)
  // ===========================================================================

  logic [  Pairs-1:0][   MAG_W:0] gap;
  logic                           commit_e2;
  logic [2*L_MAX-1:0]             survive_e2;
  logic [  L_MAX-1:0]             hard_e2;
  logic [  L_MAX-1:0][  PM_W-1:0] alt_metric_e2;
  logic [  L_MAX-1:0]             commit_active_e2;
  logic [  L_MAX-1:0][SLOT_W-1:0] commit_parent_e2;
  logic [  L_MAX-1:0]             commit_bit_e2;
  logic [  L_MAX-1:0][  PM_W-1:0] commit_pm_e2;
  logic [  L_MAX-1:0][ CRC_W-1:0] commit_crc_e2;
  logic [  L_MAX-1:0][  PC_W-1:0] commit_pc_e2;

  dzg_polar_list_select #(
      .PAIRS(Pairs)
  ) u_select (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .path_select_valid_e1       (info_e1),
      .gap_select_gap             (gap),
      .path_select_pm             (pm_q),
      .path_select_active         (active_q),
      .path_select_list_log       (job_list_log_q),
      .pe_list_leaf_llr           (pe_list_leaf_llr),
      .select_commit_valid_e2     (commit_e2),
      .select_commit_survive_e2   (survive_e2),
      .select_commit_hard_e2      (hard_e2),
      .select_commit_alt_metric_e2(alt_metric_e2)
  );

  dzg_polar_list_commit u_commit (
      .select_commit_survive_e2   (survive_e2),
      .select_commit_hard_e2      (hard_e2),
      .select_commit_alt_metric_e2(alt_metric_e2),
      .path_commit_pm             (pm_q),
      .path_commit_crc            (crc_q),
      .path_commit_pc             (pc_q),
      .path_commit_crc11          (job_crc11_q),
      .commit_path_active_e2      (commit_active_e2),
      .commit_path_parent_e2      (commit_parent_e2),
      .commit_path_bit_e2         (commit_bit_e2),
      .commit_path_pm_e2          (commit_pm_e2),
      .commit_path_crc_e2         (commit_crc_e2),
      .commit_path_pc_e2          (commit_pc_e2)
  );

  // ===========================================================================
  // Path register updates
  // ===========================================================================

  // Penalties of a known leaf (E1) and of a rate-0 row (E2) can meet, and
  // never meet a commit
  logic [L_MAX-1:0]            leaf_hard_e1;
  logic [L_MAX-1:0][MAG_W-1:0] leaf_mag_e1;
  logic [L_MAX-1:0][MAG_W-1:0] leaf_pen_e1;
  logic [L_MAX-1:0][PEN_W-1:0] rate0_pen_e2;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      leaf_hard_e1[l] = pe_list_leaf_llr[l][LLR_W-1];
      leaf_mag_e1[l] = leaf_hard_e1[l] ? MAG_W'(-pe_list_leaf_llr[l])
          : pe_list_leaf_llr[l][MAG_W-1:0];
      leaf_pen_e1[l] = (known_e1 && known_bits_e1[l] != leaf_hard_e1[l]) ? leaf_mag_e1[l] : '0;
      rate0_pen_e2[l] = rate0_e2 ? pe_list_rate0_pen[l] : '0;
    end
  end

  // PC register after the rotations of the issued operation
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      pc_turned[l] = '0;
      for (int t = 0; t < PC_W; t++) begin
        if (op_pc_turns[t]) begin
          pc_turned[l] |= PC_W'({pc_q[l], pc_q[l]} >> t);
        end
      end
      op_known_bits[l] = op_pc_leaf && pc_turned[l][0];
    end
  end

  logic [L_MAX-1:0]           pen_en;
  logic [L_MAX-1:0][PM_W-1:0] pm_penalized;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      pen_en[l] = active_q[l] && (known_e1 || rate0_e2);
      pm_penalized[l] = pm_q[l] + PM_W'(leaf_pen_e1[l]) + PM_W'(rate0_pen_e2[l]);
      if (sched_list_job_start) begin
        pm_next[l]  = '0;
        crc_next[l] = '0;
        pc_next[l]  = '0;
      end else if (commit_e2) begin
        pm_next[l]  = commit_pm_e2[l];
        crc_next[l] = commit_crc_e2[l];
        pc_next[l]  = commit_pc_e2[l];
      end else begin
        pm_next[l] = pm_penalized[l];
        crc_next[l] = crc_q[l];
        pc_next[l] = pc_turned[l];
        pc_next[l][0] = pc_turned[l][0] && !op_pc_leaf;
      end
      pm_en[l] = sched_list_job_start || (commit_e2 && commit_active_e2[l]) || pen_en[l];
    end
  end

  assign crc_en = sched_list_job_start || commit_e2;
  assign pc_en  = sched_list_job_start || commit_e2 || op_known_leaf || op_rate0_last;

  always_ff @(posedge clk) begin
    for (int l = 0; l < L_MAX; l++) begin
      if (pm_en[l]) begin
        pm_q[l] <= pm_next[l];
      end
      if (crc_en) begin
        crc_q[l] <= crc_next[l];
      end
      if (pc_en) begin
        pc_q[l] <= pc_next[l];
      end
    end
  end

  // ===========================================================================
  // Metric gaps
  // ===========================================================================

  // The gaps follow the penalties in the same cycle, because an information
  // leaf can select right after its sibling's penalty. After a commit they
  // are taken from the metrics one cycle later, which keeps the slot
  // assignment out of the gap subtraction. No penalty lands in that cycle,
  // and the next selection comes a cycle after it at the earliest.
  logic                       commit_e3;
  logic                       gap_en;
  logic [L_MAX-1:0][PM_W-1:0] gap_pm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_e3 <= 1'b0;
    end else begin
      commit_e3 <= commit_e2;
    end
  end

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      if (sched_list_job_start) begin
        gap_pm[l] = '0;
      end else if (pen_en[l]) begin
        gap_pm[l] = pm_penalized[l];
      end else begin
        gap_pm[l] = pm_q[l];
      end
    end
  end

  assign gap_en = sched_list_job_start || known_e1 || rate0_e2 || commit_e3;

  dzg_polar_list_gap #(
      .PAIRS(Pairs)
  ) u_gap (
      .clk             (clk),
      .path_gap_en     (gap_en),
      .path_gap_pm_next(gap_pm),
      .gap_rank_gap    (gap)
  );

  // active = min(2^i, L_job) after i information leaves
  assign active_next = sched_list_job_start ? L_MAX'(1) : commit_active_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= L_MAX'(1);
      info_count_q <= '0;
    end else if (sched_list_job_start || commit_e2) begin
      active_q     <= active_next;
      info_count_q <= sched_list_job_start ? '0 : info_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Fork, partial-sum update and traceback row
  // ===========================================================================

  logic [L_MAX-1:0][SLOT_W-1:0] self_slot;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      self_slot[l] = SLOT_W'(l);
    end
  end

  assign list_pe_fork_valid  = commit_e2;
  assign list_pe_fork_parent = commit_parent_e2;

  // The commit owns E2 of an information leaf, when sched issues nothing
  assign list_psum_upd_valid = commit_e2 || op_known_leaf || op_rate0_last;

  always_comb begin
    if (commit_e2) begin
      list_psum_upd.stage  = '0;
      list_psum_upd.leaf   = info_leaf_e2;
      list_psum_upd.copy   = 1'b1;
      list_psum_upd_bits   = commit_bit_e2;
      list_psum_upd_parent = commit_parent_e2;
    end else begin
      list_psum_upd.stage  = op_leaf ? '0 : sched_core_op.stage;
      list_psum_upd.leaf   = sched_core_op.leaf;
      list_psum_upd.copy   = 1'b0;
      list_psum_upd_bits   = op_known_bits;
      list_psum_upd_parent = self_slot;
    end
  end

  polar_tb_entry_t [L_MAX-1:0] tb_row;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      tb_row[l].parent    = commit_active_e2[l] ? commit_parent_e2[l] : '0;
      tb_row[l].bit_value = commit_active_e2[l] && commit_bit_e2[l];
    end
  end

  assign list_egress_tb_wr_valid = commit_e2;
  assign list_egress_tb_wr_buf   = job_tbuf_q;
  assign list_egress_tb_wr_row   = info_count_q;
  assign list_egress_tb_wr_data  = tb_row;

  // ===========================================================================
  // Choice
  // ===========================================================================

  logic [L_MAX-1:0] crc_zero;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      crc_zero[l] = crc_q[l] == '0;
    end
  end

  dzg_polar_list_choice u_choice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_list_job_end      (sched_list_job_end),
      .path_choice_pm          (pm_q),
      .path_choice_crc_zero    (crc_zero),
      .path_choice_slots       (job_slots_q),
      .path_choice_tbuf        (job_tbuf_q),
      .list_egress_result_valid(list_egress_result_valid),
      .list_egress_result_buf  (list_egress_result_buf),
      .list_egress_result      (list_egress_result)
  );

endmodule

// =============================================================================
// dzg_polar_list_formal.sv : list slot, survivor and metric proofs
// =============================================================================

module dzg_polar_list_formal
  import dzg_polar_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // abstract sched
    input logic                                 free_job_start,
    input logic                                 free_job_end,
    input polar_ctx_t                           free_ctx,
    input logic                                 free_op_valid,
    input polar_op_t                            free_op,
    // abstract pe
    input logic        [L_MAX-1:0][LLR_W-1:0]   free_leaf_llr,
    input logic        [L_MAX-1:0][PEN_W-1:0]   free_rate0_pen
);

  localparam int Pairs   = (L_MAX > 1) ? L_MAX * (L_MAX - 1) / 2 : 1;
  localparam int BudgetW = LEAF_W + 2;
  localparam int WideW   = PM_W + 2;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [L_MAX-1:0][PEN_W-1:0]  rate0_pen;
  logic                         fork_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] fork_parent;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         upd_valid;
  polar_psum_upd_t              upd;
  logic [L_MAX-1:0]             upd_bits;
  logic [L_MAX-1:0][SLOT_W-1:0] upd_parent;
  logic                         tb_wr_valid;
  logic [TBUF_W-1:0]            tb_wr_buf;
  logic [K_W-1:0]               tb_wr_row;
  logic [TB_ROW_W-1:0]          tb_wr_data;
  logic                         result_valid;
  logic [TBUF_W-1:0]            result_buf;
  polar_result_t                result;
  /* verilator lint_on UNUSEDSIGNAL */

  dzg_polar_list u_list (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_core_op_valid     (free_op_valid),
      .sched_core_op           (free_op),
      .sched_core_ctx          (free_ctx),
      .sched_list_job_start    (free_job_start),
      .sched_list_job_end      (free_job_end),
      .pe_list_leaf_llr        (free_leaf_llr),
      .pe_list_rate0_pen       (rate0_pen),
      .list_pe_fork_valid      (fork_valid),
      .list_pe_fork_parent     (fork_parent),
      .list_psum_upd_valid     (upd_valid),
      .list_psum_upd           (upd),
      .list_psum_upd_bits      (upd_bits),
      .list_psum_upd_parent    (upd_parent),
      .list_egress_tb_wr_valid (tb_wr_valid),
      .list_egress_tb_wr_buf   (tb_wr_buf),
      .list_egress_tb_wr_row   (tb_wr_row),
      .list_egress_tb_wr_data  (tb_wr_data),
      .list_egress_result_valid(result_valid),
      .list_egress_result_buf  (result_buf),
      .list_egress_result      (result)
  );

  // ===========================================================================
  // Abstract sched and pe
  // ===========================================================================

  // Operations follow the issue rules of sched: none in the two cycles after
  // an information leaf or in the job start cycle, and a job starts or ends
  // only when no leaf or rate-0 row is in flight. The leaves and rate-0 rows
  // of a job cover at most N_MAX leaves, which bounds every metric.
  logic                  started_q;
  logic                  op_known;
  logic                  op_info;
  logic                  op_rate0;
  logic [1:0]            info_q;
  logic [1:0]            rate0_q;
  logic                  known_q;
  logic [BudgetW-1:0]    budget_q;
  logic [BudgetW-1:0]    op_leaves;
  logic [LLOG_W-1:0]     list_log_q;
  logic                  quiet;
  logic                  env_ok;

  assign op_known = free_op_valid && (free_op.kind == OP_LEAF) && (free_op.ltype != LEAF_INFO);
  assign op_info  = free_op_valid && (free_op.kind == OP_LEAF) && (free_op.ltype == LEAF_INFO);
  assign op_rate0 = free_op_valid && (free_op.kind == OP_RATE0);
  assign quiet    = (info_q == '0) && (rate0_q == '0) && !known_q;

  always_comb begin
    op_leaves = '0;
    if (op_known || op_info) op_leaves = BudgetW'(1);
    if (op_rate0) op_leaves = (32'(free_op.stage) < P_LOG) ? (BudgetW'(1) << free_op.stage) : BudgetW'(P);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      info_q     <= '0;
      rate0_q    <= '0;
      known_q    <= 1'b0;
      budget_q   <= '0;
      list_log_q <= '0;
    end else begin
      info_q  <= {info_q[0], op_info};
      rate0_q <= {rate0_q[0], op_rate0};
      known_q <= op_known;
      if (free_job_start) begin
        started_q  <= 1'b1;
        budget_q   <= '0;
        list_log_q <= free_ctx.list_log;
      end else begin
        budget_q <= budget_q + op_leaves;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < L_MAX; l++) rate0_pen[l] = rate0_q[1] ? free_rate0_pen[l] : '0;
  end

  always_comb begin
    // an information leaf never follows a rate-0 row, whose penalty would
    // land after the selection
    env_ok = (!free_op_valid || (started_q && !free_job_start && (info_q == '0)
                                 && !(op_info && rate0_q[0])
                                 && (free_op.kind != 2'd3)
                                 && ((free_op.kind == OP_LEAF) == (free_op.stage == '0))
                                 && (free_op.ltype != 2'd3)
                                 && (32'(free_op.stage) < NMAX_LOG)
                                 && (32'(budget_q) + 32'(op_leaves) <= N_MAX)))
             && (!free_job_start || (quiet && ((1 << free_ctx.list_log) <= L_MAX)))
             && (!free_job_end || quiet);
    for (int l = 0; l < L_MAX; l++) begin
      env_ok = env_ok && (free_leaf_llr[l] != LLR_W'(1 << (LLR_W - 1)));
      // a rate-0 row of 2^s values below P, or of P values, at most LLR_MAX each
      env_ok = env_ok && (32'(free_rate0_pen[l]) <= LLR_MAX * P);
    end
  end

  // the budget of the rows two cycles back bounds each rate-0 penalty
  logic [1:0][BudgetW-1:0] rate0_leaves_q;

  always_ff @(posedge clk) rate0_leaves_q <= {rate0_leaves_q[0], op_leaves};

  logic pen_ok;

  always_comb begin
    pen_ok = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      pen_ok = pen_ok && (!rate0_q[1] || (32'(free_rate0_pen[l]) <= LLR_MAX * 32'(rate0_leaves_q[1])));
    end
  end

  // ===========================================================================
  // Reference selection at E1
  // ===========================================================================

  // Candidate 2 l + u of active slot l has metric PM_l, plus abs(LLR) when u
  // differs from the hard decision. The first min(2 active, L_job) in
  // order of metric, then index, survive.
  logic [2*L_MAX-1:0]             cand_valid;
  logic [2*L_MAX-1:0][WideW-1:0]  cand_metric;
  logic [2*L_MAX-1:0]             cand_survive;
  int                             active_count;
  int                             keep_count;

  always_comb begin
    active_count = 0;
    for (int l = 0; l < L_MAX; l++) begin
      logic             hard;
      logic [MAG_W-1:0] mag;
      hard = free_leaf_llr[l][LLR_W-1];
      mag  = hard ? MAG_W'(-free_leaf_llr[l]) : free_leaf_llr[l][MAG_W-1:0];
      if (u_list.active_q[l]) active_count++;
      for (int u = 0; u < 2; u++) begin
        cand_valid[2*l+u]  = u_list.active_q[l];
        cand_metric[2*l+u] = WideW'(u_list.pm_q[l]) + ((1'(u) != hard) ? WideW'(mag) : '0);
      end
    end
    keep_count = 2 * active_count;
    if (keep_count > (1 << list_log_q)) keep_count = 1 << list_log_q;
    for (int c = 0; c < 2 * L_MAX; c++) begin
      int ahead;
      ahead = 0;
      for (int d = 0; d < 2 * L_MAX; d++) begin
        if (cand_valid[d] && ((cand_metric[d] < cand_metric[c])
                              || ((cand_metric[d] == cand_metric[c]) && (d < c)))) begin
          ahead++;
        end
      end
      cand_survive[c] = cand_valid[c] && (ahead < keep_count);
    end
  end

  logic [2*L_MAX-1:0]            ref_survive_q;
  logic [2*L_MAX-1:0][WideW-1:0] ref_metric_q;

  always_ff @(posedge clk) begin
    if (u_list.info_e1) begin
      ref_survive_q <= cand_survive;
      ref_metric_q  <= cand_metric;
    end
  end

  // ===========================================================================
  // Slots after each information leaf
  // ===========================================================================

  logic [1:0]       leaves_q;
  logic [L_MAX-1:0] active_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaves_q <= '0;
    end else if (free_job_start) begin
      leaves_q <= '0;
    end else if (u_list.commit_e2 && (leaves_q != 2'd3)) begin
      leaves_q <= leaves_q + 1'b1;
    end
  end

  always_comb begin
    int count;
    count = 1 << leaves_q;
    if (count > (1 << list_log_q)) count = 1 << list_log_q;
    active_expected = L_MAX'((1 << count) - 1);
  end

  logic active_ok;
  logic distinct_ok;
  logic survivors_ok;
  logic metric_ok;

  always_comb begin
    logic [2*L_MAX-1:0] taken;
    active_ok = !started_q || (u_list.active_q == active_expected);
    distinct_ok = 1'b1;
    taken = '0;
    metric_ok = 1'b1;
    for (int c = 0; c < L_MAX; c++) begin
      if (u_list.commit_active_e2[c]) begin
        int cand;
        cand = 2 * int'(u_list.commit_parent_e2[c]) + int'(u_list.commit_bit_e2[c]);
        distinct_ok = distinct_ok && !taken[cand] && u_list.active_q[u_list.commit_parent_e2[c]];
        taken[cand] = 1'b1;
        metric_ok = metric_ok && (WideW'(u_list.commit_pm_e2[c]) == ref_metric_q[cand]);
      end
    end
    survivors_ok = taken == ref_survive_q;
  end

  // ===========================================================================
  // Helpers for the induction
  // ===========================================================================

  logic pipe_ok;
  logic metrics_ok;
  logic gaps_ok;

  always_comb begin
    int pair;
    int pending;
    pipe_ok = (u_list.job_list_log_q == list_log_q)
              && ((1 << list_log_q) <= L_MAX) && (32'(budget_q) <= N_MAX)
              && (u_list.info_e1 == info_q[0]) && (u_list.commit_e2 == info_q[1])
              && (u_list.rate0_e1 == rate0_q[0]) && (u_list.rate0_e2 == rate0_q[1])
              && (u_list.known_e1 == known_q)
              && (!info_q[0] || !info_q[1]) && (!rate0_q[1] || (32'(rate0_leaves_q[1]) <= P))
              && (!rate0_q[0] || (32'(rate0_leaves_q[0]) <= P))
              && (started_q || quiet)
              && !(info_q[1] && (known_q || rate0_q[0]))
              && !(info_q[0] && (known_q || rate0_q[0] || rate0_q[1]))
              && !(info_q[1] && rate0_q[1]) && (!u_list.commit_e3 || (info_q == '0));
    // the survivors chosen at E1 are as many as the list keeps, all of active slots
    if (info_q[1]) begin
      int kept;
      kept = 0;
      for (int c = 0; c < 2 * L_MAX; c++) begin
        if (ref_survive_q[c]) begin
          kept++;
          pipe_ok = pipe_ok && u_list.active_q[c/2];
        end
      end
      pipe_ok = pipe_ok && (kept == keep_count);
    end
    // leaves whose penalty or decision has not reached the metrics yet
    pending = 32'(known_q) + 32'(info_q[0]) + 32'(info_q[1])
              + (rate0_q[0] ? 32'(rate0_leaves_q[0]) : 0) + (rate0_q[1] ? 32'(rate0_leaves_q[1]) : 0);
    metrics_ok = !started_q || (pending <= 32'(budget_q));
    for (int l = 0; l < L_MAX; l++) begin
      if (started_q && u_list.active_q[l]) begin
        metrics_ok = metrics_ok && (32'(u_list.pm_q[l]) <= LLR_MAX * (32'(budget_q) - pending));
        for (int u = 0; u < 2; u++) begin
          if (info_q[1]) begin
            metrics_ok = metrics_ok && (ref_metric_q[2*l+u] >= WideW'(u_list.pm_q[l]))
                         && (ref_metric_q[2*l+u] <= WideW'(u_list.pm_q[l]) + WideW'(LLR_MAX));
          end
        end
      end
    end
    gaps_ok = 1'b1;
    pair = 0;
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = i + 1; j < L_MAX; j++) begin
        int full;
        full = int'(u_list.pm_q[j]) - int'(u_list.pm_q[i]);
        full = (full > LLR_MAX) ? LLR_MAX : (full < -LLR_MAX - 1) ? -LLR_MAX - 1 : full;
        if (started_q && u_list.active_q[j] && !u_list.commit_e3) begin
          gaps_ok = gaps_ok && (u_list.gap[pair] == (MAG_W + 1)'(full));
        end
        pair++;
      end
    end
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_env : assume (env_ok);
    m_pen : assume (pen_ok);
  end

  always_comb begin
    if (rst_n) begin
      f_active : assert (active_ok);
      f_distinct : assert (!u_list.commit_e2 || distinct_ok);
      f_survivors : assert (!u_list.commit_e2 || survivors_ok);
      f_metric : assert (!u_list.commit_e2 || metric_ok);
      f_inv_pipe : assert (pipe_ok);
      f_inv_metrics : assert (metrics_ok);
      f_inv_gaps : assert (gaps_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int commits = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) if (rst_n && u_list.commit_e2) commits <= commits + 1;

  m_env :
  assume property (@(posedge clk) disable iff (!rst_n) env_ok)
  else sva_fail("m_env");
  m_pen :
  assume property (@(posedge clk) disable iff (!rst_n) pen_ok)
  else sva_fail("m_pen");
  a_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_ok)
  else sva_fail("a_active");
  a_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) u_list.commit_e2 |-> distinct_ok)
  else sva_fail("a_distinct");
  a_survivors :
  assert property (@(posedge clk) disable iff (!rst_n) u_list.commit_e2 |-> survivors_ok)
  else sva_fail("a_survivors");
  a_metric :
  assert property (@(posedge clk) disable iff (!rst_n) u_list.commit_e2 |-> metric_ok)
  else sva_fail("a_metric");
  a_inv_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok)
  else sva_fail("a_inv_pipe");
  a_inv_metrics :
  assert property (@(posedge clk) disable iff (!rst_n) metrics_ok)
  else sva_fail("a_inv_metrics");
  a_inv_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) gaps_ok)
  else sva_fail("a_inv_gaps");

`endif

endmodule

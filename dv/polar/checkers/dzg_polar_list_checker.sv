// =============================================================================
// dzg_polar_list_checker.sv : list slots, survivors, rows and results
// =============================================================================

module dzg_polar_list_checker
  import dzg_polar_pkg::*;
#(
    parameter int PAIRS = 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   sched_core_op_valid,
    input polar_ctx_t                             sched_core_ctx,
    input logic                                   sched_list_job_start,
    input logic                                   sched_list_job_end,
    input logic          [ L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen,
    input logic                                   list_egress_tb_wr_valid,
    input logic          [   K_W-1:0]             list_egress_tb_wr_row,
    input logic          [TBUF_W-1:0]             list_egress_tb_wr_buf,
    input logic                                   list_egress_result_valid,
    input logic          [TBUF_W-1:0]             list_egress_result_buf,
    input polar_result_t                          list_egress_result,
    input logic          [LLOG_W-1:0]             job_list_log_q,
    input logic          [TBUF_W-1:0]             job_tbuf_q,
    input logic          [ L_MAX-1:0]             active_q,
    input logic          [ L_MAX-1:0][  PM_W-1:0] pm_q,
    input logic          [ PAIRS-1:0][   MAG_W:0] gap,
    input logic                                   op_known_leaf,
    input logic                                   op_rate0_last,
    input logic                                   known_e1,
    input logic                                   rate0_e1,
    input logic                                   rate0_e2,
    input logic                                   info_e1,
    input logic                                   commit_e2,
    input logic          [ L_MAX-1:0]             commit_active_e2,
    input logic          [ L_MAX-1:0][SLOT_W-1:0] commit_parent_e2,
    input logic          [ L_MAX-1:0]             commit_bit_e2
);

  localparam int MetricMax = N_MAX * LLR_MAX;
  localparam int GapMax = 2 ** MAG_W - 1;
  localparam int GapMin = -(2 ** MAG_W);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  // ===========================================================================
  // Job bookkeeping
  // ===========================================================================

  int   job_k;
  int   job_slots;
  int   leaves_done;
  int   rows_done;
  int   pending_ends;
  int   end_age;
  logic in_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_k        <= 0;
      job_slots    <= 1;
      leaves_done  <= 0;
      rows_done    <= 0;
      pending_ends <= 0;
      end_age      <= 0;
      in_job       <= 1'b0;
    end else begin
      if (sched_list_job_start) begin
        job_k       <= int'(sched_core_ctx.k);
        job_slots   <= 1 << sched_core_ctx.list_log;
        leaves_done <= 0;
        rows_done   <= 0;
        in_job      <= 1'b1;
      end else begin
        if (commit_e2) leaves_done <= leaves_done + 1;
        if (list_egress_tb_wr_valid) rows_done <= rows_done + 1;
        if (sched_list_job_end) in_job <= 1'b0;
      end
      pending_ends <= pending_ends + int'(sched_list_job_end) - int'(list_egress_result_valid);
      if (sched_list_job_end) begin
        end_age <= 1;
      end else if (pending_ends != 0) begin
        end_age <= end_age + 1;
      end
    end
  end

  // active = min(2^i, L_job) after i information leaves
  logic [L_MAX-1:0] active_expected;

  always_comb begin
    int count;
    count = (leaves_done >= 4 || (1 << leaves_done) >= job_slots) ? job_slots : 1 << leaves_done;
    active_expected = L_MAX'((64'd1 << count) - 1);
  end

  a_active_count :
  assert property (@(posedge clk) disable iff (!checks_on)
      in_job && !sched_list_job_start |-> active_q == active_expected)
  else
    $error("list: active slots %b after %0d leaves at L_job %0d", active_q, leaves_done, job_slots);

  // ===========================================================================
  // Survivors and their slots
  // ===========================================================================

  logic survivors_distinct;
  logic survivors_prefix;

  always_comb begin
    survivors_distinct = 1'b1;
    for (int a = 0; a < L_MAX; a++) begin
      for (int b = a + 1; b < L_MAX; b++) begin
        if (commit_active_e2[a] && commit_active_e2[b]
            && commit_parent_e2[a] == commit_parent_e2[b]
            && commit_bit_e2[a] == commit_bit_e2[b]) begin
          survivors_distinct = 1'b0;
        end
      end
    end
    survivors_prefix = ((commit_active_e2 + L_MAX'(1)) & commit_active_e2) == '0;
    for (int a = 0; a < L_MAX; a++) begin
      if (commit_active_e2[a] && !active_q[int'(commit_parent_e2[a])]) begin
        survivors_prefix = 1'b0;
      end
    end
  end

  a_survivors_distinct :
  assert property (@(posedge clk) disable iff (!checks_on) commit_e2 |-> survivors_distinct)
  else $error("list: two slots take the same candidate");

  a_survivors_parents :
  assert property (@(posedge clk) disable iff (!checks_on) commit_e2 |-> survivors_prefix)
  else $error("list: survivors %b are not a prefix or have an inactive parent", commit_active_e2);

  // ===========================================================================
  // Pipeline and issue
  // ===========================================================================

  a_commit_alone :
  assert property (@(posedge clk) disable iff (!checks_on)
      (info_e1 || commit_e2) |-> !sched_core_op_valid)
  else $error("list: an operation issued during an information leaf");

  a_update_alone :
  assert property (@(posedge clk) disable iff (!checks_on)
      commit_e2 |-> !op_known_leaf && !op_rate0_last)
  else $error("list: a commit meets a partial-sum update of the issued operation");

  a_job_start_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_list_job_start |-> !(known_e1 || rate0_e1 || rate0_e2 || info_e1 || commit_e2))
  else $error("list: job start with an operation in flight");

  a_rate0_pen_zero :
  assert property (@(posedge clk) disable iff (!checks_on) !rate0_e2 |-> pe_list_rate0_pen == '0)
  else $error("list: rate-0 penalty outside X + 2 of a rate-0 row");

  // ===========================================================================
  // Metrics
  // ===========================================================================

  logic metrics_bounded;
  logic gaps_match;

  always_comb begin
    int pair;
    metrics_bounded = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      if (active_q[l] && int'(pm_q[l]) > MetricMax) metrics_bounded = 1'b0;
    end
    gaps_match = 1'b1;
    pair = 0;
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = i + 1; j < L_MAX; j++) begin
        int full;
        full = int'(pm_q[j]) - int'(pm_q[i]);
        full = (full > GapMax) ? GapMax : (full < GapMin) ? GapMin : full;
        if (active_q[j] && gap[pair] != (MAG_W + 1)'(full)) gaps_match = 1'b0;
        pair++;
      end
    end
  end

  // pm_q has no reset and is loaded at job start
  a_metric_bound :
  assert property (@(posedge clk) disable iff (!checks_on) in_job |-> metrics_bounded)
  else $error("list: a path metric exceeds N_MAX x LLR_MAX");

  a_gap_current :
  assert property (@(posedge clk) disable iff (!checks_on) info_e1 |-> gaps_match)
  else $error("list: metric gaps at a selection differ from the metrics");

  // ===========================================================================
  // Traceback rows and results
  // ===========================================================================

  a_row_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_egress_tb_wr_valid |-> int'(list_egress_tb_wr_row) == rows_done
      && rows_done < job_k && list_egress_tb_wr_buf == job_tbuf_q)
  else
    $error(
        "list: traceback row %0d, expected %0d of K = %0d", list_egress_tb_wr_row, rows_done, job_k
    );

  a_row_per_leaf :
  assert property (@(posedge clk) disable iff (!checks_on) list_egress_tb_wr_valid == commit_e2)
  else $error("list: traceback row without its commit");

  a_rows_complete :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_list_job_end |-> rows_done == job_k)
  else $error("list: job end after %0d rows of K = %0d", rows_done, job_k);

  a_result_once :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_egress_result_valid |-> pending_ends != 0)
  else $error("list: result without a job end");

  a_result_in_time :
  assert property (@(posedge clk) disable iff (!checks_on) pending_ends != 0 |-> end_age <= 4)
  else $error("list: no result within four cycles of the job end");

  // the record belongs to the job that ended
  logic [TBUF_W-1:0] ended_tbuf;
  int                ended_slots;

  always_ff @(posedge clk) begin
    if (sched_list_job_end) begin
      ended_tbuf  <= job_tbuf_q;
      ended_slots <= job_slots;
    end
  end

  a_result_record :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_egress_result_valid |-> list_egress_result_buf == ended_tbuf
      && int'(list_egress_result.slot) < ended_slots && int'(list_egress_result.rank) < ended_slots
      && int'(list_egress_result.metric) <= MetricMax)
  else
    $error(
        "list: result buffer %0d slot %0d rank %0d metric %0d for a job of buffer %0d",
        list_egress_result_buf,
        list_egress_result.slot,
        list_egress_result.rank,
        list_egress_result.metric,
        ended_tbuf
    );

endmodule

bind dzg_polar_list dzg_polar_list_checker #(
    .PAIRS(Pairs)
) u_list_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_core_op_valid     (sched_core_op_valid),
    .sched_core_ctx          (sched_core_ctx),
    .sched_list_job_start    (sched_list_job_start),
    .sched_list_job_end      (sched_list_job_end),
    .pe_list_rate0_pen       (pe_list_rate0_pen),
    .list_egress_tb_wr_valid (list_egress_tb_wr_valid),
    .list_egress_tb_wr_row   (list_egress_tb_wr_row),
    .list_egress_tb_wr_buf   (list_egress_tb_wr_buf),
    .list_egress_result_valid(list_egress_result_valid),
    .list_egress_result_buf  (list_egress_result_buf),
    .list_egress_result      (list_egress_result),
    .job_list_log_q          (job_list_log_q),
    .job_tbuf_q              (job_tbuf_q),
    .active_q                (active_q),
    .pm_q                    (pm_q),
    .gap                     (gap),
    .op_known_leaf           (op_known_leaf),
    .op_rate0_last           (op_rate0_last),
    .known_e1                (known_e1),
    .rate0_e1                (rate0_e1),
    .rate0_e2                (rate0_e2),
    .info_e1                 (info_e1),
    .commit_e2               (commit_e2),
    .commit_active_e2        (commit_active_e2),
    .commit_parent_e2        (commit_parent_e2),
    .commit_bit_e2           (commit_bit_e2)
);

// =============================================================================
// dzg_qpp_checker.sv : lane distinctness and coverage of QPP accesses
// =============================================================================

module dzg_qpp_checker
  import dzg_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             iterctl_qpp_setup,
    input logic   [K_W-1:0] iterctl_qpp_k,
    /* verilator lint_off UNUSEDSIGNAL */
    input geom_t            iterctl_qpp_geom,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             qpp_iterctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input step_t            sched_all_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input lanes_t           qpp_all_rd,
    input lanes_t           qpp_xbar_wr
);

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
  // Job geometry
  // ===========================================================================

  logic [NLOG_W-1:0] job_n_log2;
  logic [   K_W-1:0] job_w;
  logic [   K_W-1:0] job_k;
  logic              job_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_n_log2 <= '0;
      job_w      <= '0;
      job_k      <= '0;
      job_known  <= 1'b0;
    end else if (iterctl_qpp_setup) begin
      job_n_log2 <= iterctl_qpp_geom.n_log2;
      job_w      <= iterctl_qpp_geom.w;
      job_k      <= iterctl_qpp_k;
      job_known  <= 1'b1;
    end
  end

  // ===========================================================================
  // Lanes of one access: distinct, inside the fold, inside the job
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lanes_ok(input lanes_t access, input logic [NLOG_W-1:0] n_log2,
                                    input logic [K_W-1:0] w);
    logic [NW-1:0] used;
    logic          ok;
    used = '0;
    ok   = 1'b1;
    for (int i = 0; i < NW; i++) begin
      if (access.active[i] != (i < (1 << n_log2))) ok = 1'b0;
      if (access.active[i]) begin
        if (used[access.lane[i]]) ok = 1'b0;
        used[access.lane[i]] = 1'b1;
        if ((int'(access.lane[i]) >> n_log2) != int'(access.fold)) ok = 1'b0;
      end
    end
    if (int'(access.fold) * ROWS + int'(access.row) >= int'(w)) ok = 1'b0;
    if (access.group_en != fold_groups(n_log2, access.fold)) ok = 1'b0;
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic rd_lanes_ok;
  logic wr_lanes_ok;

  assign rd_lanes_ok = lanes_ok(qpp_all_rd, job_n_log2, job_w);
  assign wr_lanes_ok = lanes_ok(qpp_xbar_wr, job_n_log2, job_w);

  a_rd_lanes_distinct :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_all_rd.valid || rd_lanes_ok);
  a_wr_lanes_distinct :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_lanes_ok);

`ifdef FORMAL
  // one-expression form for the formal harness
  f_rd_lanes_distinct :
  assert property (@(posedge clk) (!checks_on || !qpp_all_rd.valid || rd_lanes_ok));
  f_wr_lanes_distinct :
  assert property (@(posedge clk) (!checks_on || !qpp_xbar_wr.valid || wr_lanes_ok));
`endif

  logic setup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= iterctl_qpp_setup;
  end

  a_geom_consistent :
  assert property (@(posedge clk) disable iff (!checks_on)
    !iterctl_qpp_setup || (iterctl_qpp_k == (iterctl_qpp_geom.w << iterctl_qpp_geom.n_log2)));

  a_ready_drops :
  assert property (@(posedge clk) disable iff (!checks_on) !setup_q || !qpp_iterctl_ready);

  // ===========================================================================
  // Scoreboard: each (lane, row) of the job read once, then written once, per half-iteration
  // ===========================================================================

  logic [NW-1:0][ROWS-1:0] rd_seen;
  logic [NW-1:0][ROWS-1:0] wr_seen;
  int                      rd_count;
  int                      wr_count;
  int                      hi_k;
  logic                    hi_open;
  logic                    hi_start;
  logic                    rd_repeat;
  logic                    wr_repeat;
  logic                    wr_unread;

  assign hi_start = sched_all_step.valid && sched_all_step.seg_first && !sched_all_step.seg;

  always_comb begin
    rd_repeat = 1'b0;
    wr_repeat = 1'b0;
    wr_unread = 1'b0;
    for (int i = 0; i < NW; i++) begin
      if (qpp_all_rd.valid && qpp_all_rd.active[i] && rd_seen[qpp_all_rd.lane[i]][qpp_all_rd.row])
        rd_repeat = 1'b1;
      if (qpp_xbar_wr.valid && qpp_xbar_wr.active[i]
          && wr_seen[qpp_xbar_wr.lane[i]][qpp_xbar_wr.row])
        wr_repeat = 1'b1;
      if (qpp_xbar_wr.valid && qpp_xbar_wr.active[i]
          && !rd_seen[qpp_xbar_wr.lane[i]][qpp_xbar_wr.row])
        wr_unread = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seen  <= '0;
      wr_seen  <= '0;
      rd_count <= 0;
      wr_count <= 0;
      hi_k     <= 0;
      hi_open  <= 1'b0;
    end else begin
      if (hi_start) begin
        rd_seen  <= '0;
        wr_seen  <= '0;
        rd_count <= 0;
        wr_count <= 0;
        hi_k     <= int'(job_k);
        hi_open  <= 1'b1;
      end
      if (qpp_all_rd.valid) begin
        for (int i = 0; i < NW; i++) begin
          if (qpp_all_rd.active[i]) rd_seen[qpp_all_rd.lane[i]][qpp_all_rd.row] <= 1'b1;
        end
        rd_count <= rd_count + (1 << job_n_log2);
      end
      if (qpp_xbar_wr.valid) begin
        for (int i = 0; i < NW; i++) begin
          if (qpp_xbar_wr.active[i]) wr_seen[qpp_xbar_wr.lane[i]][qpp_xbar_wr.row] <= 1'b1;
        end
        wr_count <= wr_count + (1 << job_n_log2);
      end
    end
  end

  a_rd_once :
  assert property (@(posedge clk) disable iff (!checks_on) !rd_repeat);
  a_wr_once :
  assert property (@(posedge clk) disable iff (!checks_on) !wr_repeat);

  // a write comes in a later cycle than the read of the same address
  a_wr_after_rd :
  assert property (@(posedge clk) disable iff (!checks_on) !wr_unread);

  // the writes of a half-iteration end before the next one's first read
  a_rd_complete :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(hi_start && hi_open) || (rd_count == hi_k));
  a_wr_complete :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(hi_start && hi_open) || (wr_count == hi_k));

  a_access_needs_job :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(qpp_all_rd.valid || qpp_xbar_wr.valid) || job_known);

  // counts of the last half-iteration, for the testbench to check at its end
  function automatic logic last_complete();
    return !hi_open || ((rd_count == hi_k) && (wr_count == hi_k));
  endfunction

endmodule

bind dzg_qpp dzg_qpp_checker u_qpp_checker (.*);

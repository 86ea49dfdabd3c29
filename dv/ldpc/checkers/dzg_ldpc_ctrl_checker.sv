// =============================================================================
// dzg_ldpc_ctrl_checker.sv : scoreboard, issue order and job order
// =============================================================================

// Every rule is written as a single expression (f_) over the ports, the bound
// internals and the shadow state below, as a formal tool takes it. The
// multi-cycle forms (a_) are kept for simulation.

/* verilator lint_off SYNCASYNCNET */
module dzg_ldpc_ctrl_checker
  import dzg_ldpc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ingress_ctrl_desc_valid,
    input logic                                         ctrl_ingress_desc_ready,
    input ldpc_desc_t                                   ingress_ctrl_desc,
    input logic                                         graph_ctrl_valid,
    input logic                                         ctrl_appmem_early_valid,
    input logic                                         ctrl_appmem_early_bank,
    input logic            [    COL_W-1:0]              ctrl_appmem_early_col,
    input logic                                         ctrl_appmem_rd_valid,
    input logic                                         ctrl_appmem_rd_bank,
    input logic            [    COL_W-1:0]              ctrl_appmem_rd_col,
    input logic                                         ctrl_shift_valid,
    input logic            [  SHIFT_W-1:0]              ctrl_shift_delta,
    input logic            [      Z_W-1:0]              ctrl_shift_z,
    input logic                                         ctrl_cnu_early_valid,
    input ldpc_edge_t                                   ctrl_cnu_early_edge,
    input logic                                         ctrl_cnu_valid,
    input ldpc_edge_t                                   ctrl_cnu_edge,
    input logic                                         ctrl_cnu_verdict_valid,
    input logic                                         cnu_ctrl_write_valid,
    input ldpc_write_evt_t                              cnu_ctrl_write,
    input logic                                         cnu_ctrl_layer_valid,
    input ldpc_layer_evt_t                              cnu_ctrl_layer,
    input logic                                         ctrl_egress_valid,
    input logic                                         egress_ctrl_ready,
    input ldpc_job_end_t                                ctrl_egress_job,
    input logic                                         ctrl_regs_busy,
    input logic                                         issue_job_valid,
    input logic                                         issue_job_bank,
    input logic                                         issue_job_first,
    input logic                                         issue_job_flush,
    // bound internals
    input logic            [          1:0][   COLS-1:0] pending_q,
    input logic            [          6:0]              edges_inflight_q,
    input logic            [          1:0]              layers_inflight_q,
    input logic            [          1:0][        6:0] edges_out_q,
    input logic            [          1:0][        1:0] layers_out_q,
    input logic            [          1:0][        2:0] slot_state_q,
    input logic            [          1:0][LAYER_W-1:0] slot_m_q,
    input logic            [          1:0][ ITER_W-1:0] slot_max_iter_q,
    input logic            [          1:0]              slot_stop_q,
    input logic            [GRAPH_LAT-1:0]              side_valid_q,
    input logic                                         head_valid_q,
    input logic                                         head_pending_q,
    input ldpc_edge_t                                   head_edge_q,
    input logic                                         edges_full_q,
    input logic                                         layers_full_q,
    input logic                                         issue_verdict_valid,
    input logic                                         issue_spec_started,
    input logic            [          3:0]              credit_used_q,
    input logic            [          3:0]              fifo_count_q,
    input logic            [          2:0]              fifo_wr_ptr_q,
    input logic            [          2:0]              fifo_rd_ptr_q,
    input logic            [          2:0]              order_count_q,
    input logic                                         order_room_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [2:0] SlotFree = 3'd0;
  localparam int ShadowDepth = 8;

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && reset_seen;

  // read by the testbench at the end of a run
  int   failures = 0;

  logic accept;
  logic accept_good;
  logic egress_take;

  assign accept      = ingress_ctrl_desc_valid && ctrl_ingress_desc_ready;
  assign accept_good = accept && (ingress_ctrl_desc.err == ERR_NONE);
  assign egress_take = ctrl_egress_valid && egress_ctrl_ready;

  // Issues and writes of the last two cycles
  logic [      1:0]            issue_hist_q;
  logic [      1:0]            issue_bank_hist_q;
  logic [      1:0][COL_W-1:0] issue_col_hist_q;
  logic                        write_hist_q;
  logic                        write_bank_hist_q;
  logic [COL_W-1:0]            write_col_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_hist_q      <= '0;
      issue_bank_hist_q <= '0;
      issue_col_hist_q  <= '0;
      write_hist_q      <= 1'b0;
      write_bank_hist_q <= 1'b0;
      write_col_hist_q  <= '0;
    end else begin
      issue_hist_q      <= {issue_hist_q[0], ctrl_appmem_rd_valid};
      issue_bank_hist_q <= {issue_bank_hist_q[0], ctrl_appmem_rd_bank};
      issue_col_hist_q  <= {issue_col_hist_q[0], ctrl_appmem_rd_col};
      write_hist_q      <= cnu_ctrl_write_valid;
      write_bank_hist_q <= cnu_ctrl_write.bank;
      write_col_hist_q  <= cnu_ctrl_write.col;
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  f_issue_not_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_appmem_rd_valid && pending_q[ctrl_appmem_rd_bank][ctrl_appmem_rd_col]))
  else begin
    failures++;
    $error("%m");
  end

  a_issue_sets_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
      ctrl_appmem_rd_valid |=> pending_q[$past(
      ctrl_appmem_rd_bank
  )][$past(
      ctrl_appmem_rd_col
  )])
  else begin
    failures++;
    $error("%m");
  end

  f_issue_sets_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(issue_hist_q[0] && !pending_q[issue_bank_hist_q[0]][issue_col_hist_q[0]]))
  else begin
    failures++;
    $error("%m");
  end

  f_write_was_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(cnu_ctrl_write_valid && !pending_q[cnu_ctrl_write.bank][cnu_ctrl_write.col]))
  else begin
    failures++;
    $error("%m");
  end

  a_write_clears_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
      cnu_ctrl_write_valid |=> !pending_q[$past(
      cnu_ctrl_write.bank
  )][$past(
      cnu_ctrl_write.col
  )])
  else begin
    failures++;
    $error("%m");
  end

  f_write_clears_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(write_hist_q && pending_q[write_bank_hist_q][write_col_hist_q]))
  else begin
    failures++;
    $error("%m");
  end

  // An issued column is written or dropped before it is issued again
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic issue_here;
      logic write_here;

      assign issue_here = ctrl_appmem_rd_valid && (ctrl_appmem_rd_bank == 1'(b))
                          && (ctrl_appmem_rd_col == COL_W'(c));
      assign write_here = cnu_ctrl_write_valid && (cnu_ctrl_write.bank == 1'(b))
                          && (cnu_ctrl_write.col == COL_W'(c));

      a_write_before_reissue :
      assert property (@(posedge clk) disable iff (!checks_live)
        issue_here |=> !issue_here until_with write_here)
      else begin
        failures++;
        $error("%m");
      end
    end
  end

  f_pending_count :
  assert property (@(posedge clk) disable iff (!checks_live) $countones(
      pending_q
  ) == 32'(edges_inflight_q))
  else begin
    failures++;
    $error("%m");
  end

  f_start_empty :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(issue_job_valid && issue_job_first && (pending_q[issue_job_bank] != '0)))
  else begin
    failures++;
    $error("%m");
  end

  f_accept_free :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(accept_good && ((slot_state_q[ingress_ctrl_desc.bank] != SlotFree)
                      || (pending_q[ingress_ctrl_desc.bank] != '0)
                      || (edges_out_q[ingress_ctrl_desc.bank] != '0))))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // In-flight limits
  // ===========================================================================

  f_edges_limit :
  assert property (@(posedge clk) disable iff (!checks_live)
      32'(edges_inflight_q) <= EDGES_INFLIGHT)
  else begin
    failures++;
    $error("%m");
  end

  f_layers_limit :
  assert property (@(posedge clk) disable iff (!checks_live)
      32'(layers_inflight_q) <= LAYERS_INFLIGHT)
  else begin
    failures++;
    $error("%m");
  end

  f_edges_per_bank :
  assert property (@(posedge clk) disable iff (!checks_live)
    8'(edges_out_q[0]) + 8'(edges_out_q[1]) == 8'(edges_inflight_q))
  else begin
    failures++;
    $error("%m");
  end

  f_layers_per_bank :
  assert property (@(posedge clk) disable iff (!checks_live)
    3'(layers_out_q[0]) + 3'(layers_out_q[1]) == 3'(layers_inflight_q))
  else begin
    failures++;
    $error("%m");
  end

  f_edges_full_holds :
  assert property (@(posedge clk) disable iff (!checks_live)
    !((32'(edges_inflight_q) == EDGES_INFLIGHT) && ctrl_appmem_rd_valid))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Pipeline stages
  // ===========================================================================

  f_delta_range :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_shift_valid && (ctrl_shift_delta >= ctrl_shift_z)))
  else begin
    failures++;
    $error("%m");
  end

  a_e0_to_e2 :
  assert property (@(posedge clk) disable iff (!checks_live)
    ctrl_appmem_rd_valid |-> ##2 ctrl_cnu_valid
                             && (ctrl_cnu_edge.bank == $past(
      ctrl_appmem_rd_bank, 2
  )) && (ctrl_cnu_edge.col == $past(
      ctrl_appmem_rd_col, 2
  )))
  else begin
    failures++;
    $error("%m");
  end

  f_e0_to_e2 :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(issue_hist_q[1] && !(ctrl_cnu_valid && (ctrl_cnu_edge.bank == issue_bank_hist_q[1])
                           && (ctrl_cnu_edge.col == issue_col_hist_q[1]))))
  else begin
    failures++;
    $error("%m");
  end

  a_e1_follows_e0 :
  assert property (@(posedge clk) disable iff (!checks_live) ctrl_shift_valid == $past(
      ctrl_appmem_rd_valid
  ))
  else begin
    failures++;
    $error("%m");
  end

  f_e1_follows_e0 :
  assert property (@(posedge clk) disable iff (!checks_live) ctrl_shift_valid == issue_hist_q[0])
  else begin
    failures++;
    $error("%m");
  end

  // The early tag is the E2 tag of the next cycle
  a_early_tag :
  assert property (@(posedge clk) disable iff (!checks_live) ctrl_cnu_valid == $past(
      ctrl_cnu_early_valid
  ) && !(ctrl_cnu_valid && (ctrl_cnu_edge != $past(
      ctrl_cnu_early_edge
  ))))
  else begin
    failures++;
    $error("%m");
  end

  // Every issue reads the APP word that was requested a cycle earlier
  a_early_read :
  assert property (@(posedge clk) disable iff (!checks_live) ctrl_appmem_rd_valid |-> $past(
      ctrl_appmem_early_valid
  ) && (ctrl_appmem_rd_bank == $past(
      ctrl_appmem_early_bank
  )) && (ctrl_appmem_rd_col == $past(
      ctrl_appmem_early_col
  )))
  else begin
    failures++;
    $error("%m");
  end

  // The APP row read in a cycle is never pending, so no write lands on it
  a_early_read_free :
  assert property (@(posedge clk) disable iff (!checks_live)
      ctrl_appmem_early_valid |=> !pending_q[$past(
      ctrl_appmem_early_bank
  )][$past(
      ctrl_appmem_early_col
  )])
  else begin
    failures++;
    $error("%m");
  end

  f_graph_on_time :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(side_valid_q[GRAPH_LAT-1] && !graph_ctrl_valid))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Edge order
  // ===========================================================================

  // Shadow of the previous edge at E2 and of the iteration of each bank
  /* verilator lint_off UNUSEDSIGNAL */
  ldpc_edge_t                          prev_edge_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                prev_valid_q;
  logic       [       1:0][ITER_W-1:0] iter_q;
  logic       [       1:0][      15:0] layer_events_q;
  logic                                stopped_q;

  logic                                e2_job_first;
  logic                                e2_next_in_layer;
  logic                                e2_next_layer;
  logic                                e2_next_iter;
  logic       [ITER_W-1:0]             e2_iter;

  always_comb begin
    e2_job_first     = ctrl_cnu_edge.first_iter && (ctrl_cnu_edge.layer == '0)
                       && (ctrl_cnu_edge.index == '0);
    e2_next_in_layer = !prev_edge_q.last && (ctrl_cnu_edge.layer == prev_edge_q.layer)
                       && (ctrl_cnu_edge.index == prev_edge_q.index + 1'b1);
    e2_next_layer    = prev_edge_q.last && (prev_edge_q.layer != slot_m_q[prev_edge_q.bank] - 1'b1)
                       && (ctrl_cnu_edge.layer == prev_edge_q.layer + 1'b1)
                       && (ctrl_cnu_edge.index == '0);
    e2_next_iter     = prev_edge_q.last && (prev_edge_q.layer == slot_m_q[prev_edge_q.bank] - 1'b1)
                       && (ctrl_cnu_edge.layer == '0) && (ctrl_cnu_edge.index == '0)
                       && !ctrl_cnu_edge.first_iter;
    e2_iter          = iter_q[ctrl_cnu_edge.bank]
                       + ITER_W'(ctrl_cnu_edge.layer == '0 && ctrl_cnu_edge.index == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_edge_q    <= '0;
      prev_valid_q   <= 1'b0;
      iter_q         <= '0;
      layer_events_q <= '0;
      stopped_q      <= 1'b0;
    end else begin
      if (ctrl_cnu_valid) begin
        prev_edge_q  <= ctrl_cnu_edge;
        prev_valid_q <= 1'b1;
        if (e2_job_first) iter_q[ctrl_cnu_edge.bank] <= ITER_W'(1);
        else iter_q[ctrl_cnu_edge.bank] <= e2_iter;
      end
      for (int b = 0; b < 2; b++) begin
        if (accept_good && (ingress_ctrl_desc.bank == 1'(b))) begin
          layer_events_q[b] <= '0;
        end else if (cnu_ctrl_layer_valid && !cnu_ctrl_layer.dropped
                     && (cnu_ctrl_layer.bank == 1'(b))) begin
          layer_events_q[b] <= layer_events_q[b] + 1'b1;
        end
      end
      if (issue_job_flush) stopped_q <= 1'b1;
      else if (issue_job_valid) stopped_q <= 1'b0;
    end
  end

  // Each layer's edges once per iteration, in index order, layers in order
  f_edge_order :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && prev_valid_q && !e2_job_first
      && !((ctrl_cnu_edge.bank == prev_edge_q.bank)
           && (e2_next_in_layer || e2_next_layer || e2_next_iter))))
  else begin
    failures++;
    $error("%m");
  end

  f_first_edge :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && (ctrl_cnu_edge.first != (ctrl_cnu_edge.index == '0))))
  else begin
    failures++;
    $error("%m");
  end

  f_iterations_bounded :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && !e2_job_first && (e2_iter > slot_max_iter_q[ctrl_cnu_edge.bank])))
  else begin
    failures++;
    $error("%m");
  end

  f_after_stop :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(issue_job_valid && stopped_q && !issue_job_first))
  else begin
    failures++;
    $error("%m");
  end

  // Only layer 0 after the first iteration may be speculative, and in stop
  // mode layer 1 waits for the verdict of the iteration before.
  f_spec_layer0 :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && ctrl_cnu_edge.spec
      && ((ctrl_cnu_edge.layer != '0) || ctrl_cnu_edge.first_iter
          || !slot_stop_q[ctrl_cnu_edge.bank])))
  else begin
    failures++;
    $error("%m");
  end

  f_spec_whole_layer :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && prev_valid_q && !ctrl_cnu_edge.first
      && (ctrl_cnu_edge.spec != prev_edge_q.spec)))
  else begin
    failures++;
    $error("%m");
  end

  f_layer1_after_verdict :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_valid && slot_stop_q[ctrl_cnu_edge.bank] && !ctrl_cnu_edge.first_iter
      && (ctrl_cnu_edge.layer == LAYER_W'(1)) && ctrl_cnu_edge.first
      && (32'(layer_events_q[ctrl_cnu_edge.bank])
          < (32'(e2_iter) - 1) * 32'(slot_m_q[ctrl_cnu_edge.bank]))))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Verdict pulses
  // ===========================================================================

  logic [1:0] spec_outstanding_q;
  logic       spec_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_outstanding_q <= '0;
      spec_open_q        <= 1'b0;
    end else begin
      spec_outstanding_q <= spec_outstanding_q
                            + 2'(ctrl_cnu_valid && ctrl_cnu_edge.spec && ctrl_cnu_edge.first)
                            - 2'(ctrl_cnu_verdict_valid);
      if (ctrl_cnu_valid && ctrl_cnu_edge.spec) spec_open_q <= !ctrl_cnu_edge.last;
    end
  end

  f_one_spec_layer :
  assert property (@(posedge clk) disable iff (!checks_live) spec_outstanding_q <= 2'd1)
  else begin
    failures++;
    $error("%m");
  end

  f_verdict_for_spec :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_verdict_valid && (spec_outstanding_q == '0)))
  else begin
    failures++;
    $error("%m");
  end

  f_verdict_after_layer :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_cnu_verdict_valid && (spec_open_q || (ctrl_cnu_valid && ctrl_cnu_edge.spec))))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Job order to egress
  // ===========================================================================

  logic          [ShadowDepth-1:0][TAG_W-1:0] shadow_tag_q;
  logic          [ShadowDepth-1:0][ERR_W-1:0] shadow_err_q;
  logic          [            2:0]            shadow_wr_q;
  logic          [            2:0]            shadow_rd_q;
  logic          [            3:0]            shadow_count_q;
  logic                                       egress_hold_q;
  ldpc_job_end_t                              egress_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tag_q   <= '0;
      shadow_err_q   <= '0;
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
      egress_hold_q  <= 1'b0;
      egress_job_q   <= '0;
    end else begin
      if (accept) begin
        shadow_tag_q[shadow_wr_q] <= ingress_ctrl_desc.tag;
        shadow_err_q[shadow_wr_q] <= ingress_ctrl_desc.err;
        shadow_wr_q               <= shadow_wr_q + 1'b1;
      end
      if (egress_take) shadow_rd_q <= shadow_rd_q + 1'b1;
      shadow_count_q <= shadow_count_q + 4'(accept) - 4'(egress_take);
      egress_hold_q  <= ctrl_egress_valid && !egress_ctrl_ready;
      egress_job_q   <= ctrl_egress_job;
    end
  end

  f_egress_order :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(egress_take && ((shadow_count_q == '0)
                      || (ctrl_egress_job.tag != shadow_tag_q[shadow_rd_q])
                      || (ctrl_egress_job.err != shadow_err_q[shadow_rd_q]))))
  else begin
    failures++;
    $error("%m");
  end

  f_shadow_room :
  assert property (@(posedge clk) disable iff (!checks_live) 32'(shadow_count_q) <= ShadowDepth)
  else begin
    failures++;
    $error("%m");
  end

  f_egress_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(egress_hold_q && !(ctrl_egress_valid && (ctrl_egress_job == egress_job_q))))
  else begin
    failures++;
    $error("%m");
  end

  a_egress_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
    ctrl_egress_valid && !egress_ctrl_ready |=> ctrl_egress_valid && $stable(
      ctrl_egress_job
  ))
  else begin
    failures++;
    $error("%m");
  end

  f_rejected_fields :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_egress_valid && (ctrl_egress_job.err != ERR_NONE)
      && ((ctrl_egress_job.iterations != '0) || ctrl_egress_job.converged)))
  else begin
    failures++;
    $error("%m");
  end

  f_good_iterations :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_egress_valid && (ctrl_egress_job.err == ERR_NONE)
      && ((ctrl_egress_job.iterations == '0)
          || (ctrl_egress_job.iterations > slot_max_iter_q[ctrl_egress_job.bank]))))
  else begin
    failures++;
    $error("%m");
  end

  f_good_job_drained :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ctrl_egress_valid && (ctrl_egress_job.err == ERR_NONE)
      && ((pending_q[ctrl_egress_job.bank] != '0) || (edges_out_q[ctrl_egress_job.bank] != '0)
          || (layers_out_q[ctrl_egress_job.bank] != '0))))
  else begin
    failures++;
    $error("%m");
  end

  f_busy :
  assert property (@(posedge clk) disable iff (!checks_live)
      ctrl_regs_busy == (shadow_count_q != '0))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Invariants behind the proofs
  // ===========================================================================

  logic             early_hist_q;
  logic             early_bank_hist_q;
  logic [COL_W-1:0] early_col_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_hist_q      <= 1'b0;
      early_bank_hist_q <= 1'b0;
      early_col_hist_q  <= '0;
    end else begin
      early_hist_q      <= ctrl_appmem_early_valid;
      early_bank_hist_q <= ctrl_appmem_early_bank;
      early_col_hist_q  <= ctrl_appmem_early_col;
    end
  end

  f_head_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
    !head_valid_q || (head_pending_q == pending_q[head_edge_q.bank][head_edge_q.col]))
  else begin
    failures++;
    $error("%m");
  end

  f_early_history :
  assert property (@(posedge clk) disable iff (!checks_live)
    (early_hist_q == (head_valid_q && !head_pending_q))
    && (early_bank_hist_q == head_edge_q.bank) && (early_col_hist_q == head_edge_q.col))
  else begin
    failures++;
    $error("%m");
  end

  f_edges_full_flag :
  assert property (@(posedge clk) disable iff (!checks_live)
    edges_full_q == (32'(edges_inflight_q) == EDGES_INFLIGHT))
  else begin
    failures++;
    $error("%m");
  end

  f_layers_full_flag :
  assert property (@(posedge clk) disable iff (!checks_live)
    layers_full_q == (32'(layers_inflight_q) == LAYERS_INFLIGHT))
  else begin
    failures++;
    $error("%m");
  end

  f_fetch_credit :
  assert property (@(posedge clk) disable iff (!checks_live)
    (32'(credit_used_q) == 32'(fifo_count_q) + 32'($countones(side_valid_q)))
    && (credit_used_q <= 4'd8))
  else begin
    failures++;
    $error("%m");
  end

  f_fetch_pointers :
  assert property (@(posedge clk) disable iff (!checks_live)
    (fifo_wr_ptr_q - fifo_rd_ptr_q == 3'(fifo_count_q)) && (fifo_count_q <= 4'd8))
  else begin
    failures++;
    $error("%m");
  end

  f_order_count :
  assert property (@(posedge clk) disable iff (!checks_live)
    (32'(order_count_q) == 32'(shadow_count_q)) && !(order_room_q && (order_count_q == 3'd4)))
  else begin
    failures++;
    $error("%m");
  end

  // ===========================================================================
  // Verdict ahead of the speculative layer
  // ===========================================================================

  // Counted for the testbench that holds back write events to reach it
  int verdict_first = 0;

  always_ff @(posedge clk) begin
    if (checks_live && issue_verdict_valid && !issue_spec_started) verdict_first++;
  end

  c_verdict_first :
  cover property (@(posedge clk) disable iff (!checks_live)
      issue_verdict_valid && !issue_spec_started);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind dzg_ldpc_ctrl dzg_ldpc_ctrl_checker u_ctrl_checker (
    .*,
    .pending_q        (u_issue.pending_q),
    .edges_inflight_q (u_issue.edges_inflight_q),
    .layers_inflight_q(u_issue.layers_inflight_q),
    .edges_out_q      (u_job.edges_out_q),
    .layers_out_q     (u_job.layers_out_q),
    .slot_state_q     (u_job.slot_state_q),
    .slot_m_q         (u_job.slot_m_q),
    .slot_max_iter_q  (u_job.slot_max_iter_q),
    .slot_stop_q      (u_job.slot_stop_q),
    .side_valid_q     (u_fetch.side_valid_q),
    .head_valid_q     (u_issue.head_valid_q),
    .head_pending_q   (u_issue.head_pending_q),
    .head_edge_q      (u_issue.head_edge_q),
    .edges_full_q     (u_issue.edges_full_q),
    .layers_full_q    (u_issue.layers_full_q),
    .issue_verdict_valid(u_issue.verdict_valid),
    .issue_spec_started (u_issue.spec_started),
    .credit_used_q    (u_fetch.credit_used_q),
    .fifo_count_q     (u_fetch.fifo_count_q),
    .fifo_wr_ptr_q    (u_fetch.fifo_wr_ptr_q),
    .fifo_rd_ptr_q    (u_fetch.fifo_rd_ptr_q),
    .order_count_q    (u_job.order_count_q),
    .order_room_q     (u_job.order_room_q)
);

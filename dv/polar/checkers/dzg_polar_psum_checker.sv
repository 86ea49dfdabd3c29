// =============================================================================
// dzg_polar_psum_checker.sv : psum update fields and stage writes
// =============================================================================

module dzg_polar_psum_checker
  import dzg_polar_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       sched_core_op_valid,
    input polar_op_t                                  sched_core_op,
    input logic                                       list_psum_upd_valid,
    input polar_psum_upd_t                            list_psum_upd,
    input logic            [   L_MAX-1:0][SLOT_W-1:0] list_psum_upd_parent,
    input logic            [NMAX_LOG-1:0]             stage_wr,
    input logic            [NMAX_LOG-1:0]             stage_en,
    input logic            [   L_MAX-1:0][ N_MAX-2:0] ps_q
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
  // Update and operation fields
  // ===========================================================================

  logic leaf_aligned;
  logic parents_valid;

  always_comb begin
    leaf_aligned = 1'b1;
    for (int k = 0; k < NMAX_LOG; k++) begin
      if (k < int'(list_psum_upd.stage) && list_psum_upd.leaf[k]) leaf_aligned = 1'b0;
    end
    parents_valid = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      if (int'(list_psum_upd_parent[l]) >= L_MAX) parents_valid = 1'b0;
    end
  end

  a_upd_stage :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_psum_upd_valid |-> int'(list_psum_upd.stage) < NMAX_LOG && leaf_aligned)
  else $error("psum: update of stage %0d at leaf %0d", list_psum_upd.stage, list_psum_upd.leaf);

  a_upd_copy_leaf :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_psum_upd_valid && list_psum_upd.copy |-> list_psum_upd.stage == '0 && parents_valid)
  else $error("psum: copy with stage %0d or a parent outside the list", list_psum_upd.stage);

  a_op_row :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid |-> int'(sched_core_op.stage) < NMAX_LOG
      && (int'(sched_core_op.row) + 1) * P <= ((1 << sched_core_op.stage) > P
      ? (1 << sched_core_op.stage) : P))
  else $error("psum: operation row %0d of stage %0d", sched_core_op.row, sched_core_op.stage);

  // ===========================================================================
  // Stage writes
  // ===========================================================================

  a_one_stage :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(stage_wr))
  else $error("psum: stages %b written by one update", stage_wr);

  for (genvar k = 0; k < NMAX_LOG; k++) begin : g_stage
    localparam int Base = (1 << k) - 1;
    localparam int Size = 1 << k;

    for (genvar l = 0; l < L_MAX; l++) begin : g_slot
      a_stage_hold :
      assert property (@(posedge clk) disable iff (!checks_on) !stage_en[k] |=> $stable(
          ps_q[l][Base+:Size]
      ))
      else $error("psum: stage %0d of slot %0d changed without an update", k, l);

      a_stage_copy :
      assert property (@(posedge clk) disable iff (!checks_on)
          list_psum_upd_valid && list_psum_upd.copy && !stage_wr[k]
          |=> ps_q[l][Base+:Size] === $past(
          ps_q[list_psum_upd_parent[l]][Base+:Size]
      ))
      else $error("psum: stage %0d of slot %0d is not its parent's after a copy", k, l);
    end
  end

endmodule

bind dzg_polar_psum dzg_polar_psum_checker u_psum_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sched_core_op_valid (sched_core_op_valid),
    .sched_core_op       (sched_core_op),
    .list_psum_upd_valid (list_psum_upd_valid),
    .list_psum_upd       (list_psum_upd),
    .list_psum_upd_parent(list_psum_upd_parent),
    .stage_wr            (stage_wr),
    .stage_en            (stage_en),
    .ps_q                (ps_q)
);

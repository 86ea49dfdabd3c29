// =============================================================================
// dzg_polar_pe_checker.sv : pe operation fields and pointer table checks
// =============================================================================

module dzg_polar_pe_checker
  import dzg_polar_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           sched_core_op_valid,
    // the leaf fields and g are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input polar_op_t                                      sched_core_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           list_pe_fork_valid,
    input logic      [L_MAX-1:0][  SLOT_W-1:0]            list_pe_fork_parent,
    input logic      [L_MAX-1:0][NMAX_LOG-1:1][L_MAX-1:0] ptr_copy_q
);

  typedef logic [L_MAX-1:0][NMAX_LOG-1:1][L_MAX-1:0] table_t;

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
  // Operation fields
  // ===========================================================================

  logic op_stage_valid;
  int   op_rows;

  assign op_stage_valid = sched_core_op_valid && (sched_core_op.kind == OP_STAGE);
  assign op_rows = ((1 << sched_core_op.stage) > P) ? ((1 << sched_core_op.stage) / P) : 1;

  a_op_kind :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid |-> sched_core_op.kind inside {OP_STAGE, OP_RATE0, OP_LEAF})
  else $error("pe: operation kind %0d", sched_core_op.kind);

  a_op_stage :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid |-> int'(sched_core_op.stage) < NMAX_LOG)
  else $error("pe: operation stage %0d not below %0d", sched_core_op.stage, NMAX_LOG);

  a_op_row :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid && (int'(sched_core_op.stage) < NMAX_LOG)
      |-> int'(sched_core_op.row) < op_rows)
  else $error("pe: row %0d of a stage-%0d operation", sched_core_op.row, sched_core_op.stage);

  a_op_leaf_stage :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid |-> ((sched_core_op.kind == OP_LEAF) == (sched_core_op.stage == '0)))
  else $error("pe: kind %0d at stage %0d", sched_core_op.kind, sched_core_op.stage);

  // the smallest code has its root operation at stage N_MIN_LOG - 1
  a_op_root_stage :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_core_op_valid && sched_core_op.root |-> int'(sched_core_op.stage) >= N_MIN_LOG - 1)
  else $error("pe: root operation at stage %0d", sched_core_op.stage);

  a_fork_alone :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(list_pe_fork_valid && sched_core_op_valid))
  else $error("pe: fork in an operation cycle");

  // ===========================================================================
  // Pointer table
  // ===========================================================================

  logic   table_onehot;
  logic   stage_own;
  table_t fork_table;

  always_comb begin
    table_onehot = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      for (int t = 1; t < NMAX_LOG; t++) begin
        if (!$onehot(ptr_copy_q[l][t])) table_onehot = 1'b0;
      end
    end
  end

  // stage_own compares with the stage of the previous cycle's operation
  logic [STAGE_W-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q <= sched_core_op.stage;
  end

  always_comb begin
    stage_own = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      for (int t = 1; t < NMAX_LOG; t++) begin
        if ((int'(stage_q) == t) && (ptr_copy_q[l][t] != (L_MAX'(1) << l))) stage_own = 1'b0;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      fork_table[l] = ptr_copy_q[int'(list_pe_fork_parent[l])%L_MAX];
    end
  end

  a_ptr_onehot :
  assert property (@(posedge clk) disable iff (!checks_on) table_onehot)
  else $error("pe: a copy pointer is not one-hot");

  a_ptr_stage_own :
  assert property (@(posedge clk) disable iff (!checks_on) op_stage_valid |=> stage_own)
  else $error("pe: a slot's stage-%0d pointer names another copy after the operation", stage_q);

  a_ptr_fork :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_pe_fork_valid |=> ptr_copy_q == $past(
      fork_table
  ))
  else $error("pe: pointer rows after a fork differ from the parents' rows");

  a_ptr_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      !list_pe_fork_valid && !op_stage_valid |=> ptr_copy_q == $past(
      ptr_copy_q
  ))
  else $error("pe: pointers changed without a stage operation or fork");

endmodule

bind dzg_polar_pe dzg_polar_pe_checker u_pe_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_core_op_valid(sched_core_op_valid),
    .sched_core_op      (sched_core_op),
    .list_pe_fork_valid (list_pe_fork_valid),
    .list_pe_fork_parent(list_pe_fork_parent),
    .ptr_copy_q         (ptr_copy_q)
);

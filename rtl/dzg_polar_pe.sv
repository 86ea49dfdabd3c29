// =============================================================================
// dzg_polar_pe.sv : stage LLRs, copy pointers and processing elements
// =============================================================================

module dzg_polar_pe
  import dzg_polar_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               sched_core_op_valid,
    // last, leaf and ltype are for psum and list
    /* verilator lint_off UNUSEDSIGNAL */
    input  polar_op_t                          sched_core_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [P*CH_W-1:0]             chmem_pe_rd_a,
    input  logic      [P*CH_W-1:0]             chmem_pe_rd_b,
    input  logic      [ L_MAX-1:0][     P-1:0] psum_pe_beta,
    input  logic                               list_pe_fork_valid,
    input  logic      [ L_MAX-1:0][SLOT_W-1:0] list_pe_fork_parent,
    output logic      [ L_MAX-1:0][ LLR_W-1:0] pe_list_leaf_llr,
    output logic      [ L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen
);

  localparam int SmallPtrStages = (P_LOG < NMAX_LOG - 1) ? P_LOG : NMAX_LOG - 1;
  localparam int SmallValues = P - 2;

  // ===========================================================================
  // Operation decode
  // ===========================================================================

  logic op_stage_valid;
  logic op_rate0_valid;
  logic op_leaf_valid;

  assign op_stage_valid = sched_core_op_valid && (sched_core_op.kind == OP_STAGE);
  assign op_rate0_valid = sched_core_op_valid && (sched_core_op.kind == OP_RATE0);
  assign op_leaf_valid  = sched_core_op_valid && (sched_core_op.kind == OP_LEAF);

  // ===========================================================================
  // Pointer table
  // ===========================================================================

  logic [L_MAX-1:0][NMAX_LOG-1:1][L_MAX-1:0] ptr_copy_q;

  dzg_polar_pe_ptr u_ptr (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_stage_valid     (op_stage_valid),
      .op_stage           (sched_core_op.stage),
      .list_pe_fork_valid (list_pe_fork_valid),
      .list_pe_fork_parent(list_pe_fork_parent),
      .ptr_copy_q         (ptr_copy_q)
  );

  // The row elements take their copy select from the pointers of the
  // operation's source stage, each bit an AND-OR of pointer flops. The
  // selects are low in a root operation, which reads the channel.
  logic [L_MAX-1:0][L_MAX-1:0] xbar_rows_select;

  always_comb begin
    xbar_rows_select = '0;
    for (int l = 0; l < L_MAX; l++) begin
      for (int t = P_LOG + 1; t < NMAX_LOG; t++) begin
        xbar_rows_select[l] |= {L_MAX{(sched_core_op.stage == STAGE_W'(t - 1)) && !sched_core_op.root}}
            & ptr_copy_q[l][t];
      end
    end
  end

  logic [L_MAX-1:0][SmallPtrStages:1][L_MAX-1:0] ptr_small_copy;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      for (int t = 1; t <= SmallPtrStages; t++) begin
        ptr_small_copy[l][t] = ptr_copy_q[l][t];
      end
    end
  end

  // ===========================================================================
  // Row stages
  // ===========================================================================

  logic [L_MAX-1:0][P-1:0][LLR_W-1:0] rows_value;
  logic [L_MAX-1:0][P-1:0][LLR_W-1:0] rows_small_top;

  dzg_polar_pe_rows u_rows (
      .clk             (clk),
      .op_stage_valid  (op_stage_valid),
      .op_g            (sched_core_op.g),
      .op_root         (sched_core_op.root),
      .op_stage        (sched_core_op.stage),
      .op_row          (sched_core_op.row),
      .chmem_pe_rd_a   (chmem_pe_rd_a),
      .chmem_pe_rd_b   (chmem_pe_rd_b),
      .psum_pe_beta    (psum_pe_beta),
      .xbar_rows_select(xbar_rows_select),
      .rows_value      (rows_value),
      .rows_small_top  (rows_small_top)
  );

  // ===========================================================================
  // Small stages and leaves
  // ===========================================================================

  logic [L_MAX-1:0][        P/2-1:0]            psum_small_beta;
  logic [L_MAX-1:0][SmallValues-1:0][LLR_W-1:0] small_pen_value;
  logic [L_MAX-1:0][      LLR_W-1:0]            small_leaf_llr;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      psum_small_beta[l] = psum_pe_beta[l][P/2-1:0];
    end
  end

  dzg_polar_pe_small #(
      .SMALL_PTR_STAGES(SmallPtrStages),
      .SMALL_VALUES    (SmallValues)
  ) u_small (
      .clk            (clk),
      .op_stage_valid (op_stage_valid),
      .op_g           (sched_core_op.g),
      .op_root        (sched_core_op.root),
      .op_stage       (sched_core_op.stage),
      .psum_small_beta(psum_small_beta),
      .ptr_small_copy (ptr_small_copy),
      .rows_small_top (rows_small_top),
      .rows_small_root(rows_value),
      .small_pen_value(small_pen_value),
      .small_leaf_llr (small_leaf_llr)
  );

  // Leaf LLRs are held between leaf operations
  logic [L_MAX-1:0][LLR_W-1:0] leaf_llr_e1;

  always_ff @(posedge clk) begin
    if (op_leaf_valid) begin
      leaf_llr_e1 <= small_leaf_llr;
    end
  end

  assign pe_list_leaf_llr = leaf_llr_e1;

  // ===========================================================================
  // Rate-0 penalties
  // ===========================================================================

  dzg_polar_pe_pen #(
      .SMALL_VALUES(SmallValues)
  ) u_pen (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_rate0_valid   (op_rate0_valid),
      .op_root          (sched_core_op.root),
      .op_stage         (sched_core_op.stage),
      .rows_pen_value   (rows_value),
      .small_pen_value  (small_pen_value),
      .pe_list_rate0_pen(pe_list_rate0_pen)
  );

endmodule

// =============================================================================
// dzg_polar_ptr_formal.sv : stage copy pointer table proofs
// =============================================================================

module dzg_polar_ptr_formal
  import dzg_polar_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              free_stage_valid,
    input logic [ STAGE_W-1:0]               free_stage,
    input logic                              free_fork_valid,
    input logic [   L_MAX-1:0][SLOT_W-1:0]   free_fork_parent
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [L_MAX-1:0][NMAX_LOG-1:1][L_MAX-1:0] ptr_copy_q;

  dzg_polar_pe_ptr u_ptr (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_stage_valid     (free_stage_valid),
      .op_stage           (free_stage),
      .list_pe_fork_valid (free_fork_valid),
      .list_pe_fork_parent(free_fork_parent),
      .ptr_copy_q         (ptr_copy_q)
  );

  // ===========================================================================
  // Lineage of every slot and stage
  // ===========================================================================

  // The slot whose stage operation wrote the LLRs that a slot holds at a
  // stage. A stage operation writes every slot's own copy, and a fork hands
  // the parent's lineage to the child.
  logic [L_MAX-1:0][NMAX_LOG-1:1][SLOT_W-1:0] origin_q;
  logic                                       stage_done_q;
  logic [ STAGE_W-1:0]                        stage_done_q_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < L_MAX; l++) begin
        for (int t = 1; t < NMAX_LOG; t++) origin_q[l][t] <= SLOT_W'(l);
      end
      stage_done_q       <= 1'b0;
      stage_done_q_stage <= '0;
    end else begin
      stage_done_q       <= free_stage_valid;
      stage_done_q_stage <= free_stage;
      for (int l = 0; l < L_MAX; l++) begin
        for (int t = 1; t < NMAX_LOG; t++) begin
          if (free_fork_valid) begin
            origin_q[l][t] <= origin_q[free_fork_parent[l]][t];
          end else if (free_stage_valid && (free_stage == STAGE_W'(t))) begin
            origin_q[l][t] <= SLOT_W'(l);
          end
        end
      end
    end
  end

  logic onehot_ok;
  logic own_ok;
  logic lineage_ok;
  logic env_ok;

  always_comb begin
    onehot_ok  = 1'b1;
    own_ok     = 1'b1;
    lineage_ok = 1'b1;
    for (int l = 0; l < L_MAX; l++) begin
      for (int t = 1; t < NMAX_LOG; t++) begin
        onehot_ok = onehot_ok && (ptr_copy_q[l][t] != '0)
                    && ((ptr_copy_q[l][t] & (ptr_copy_q[l][t] - 1'b1)) == '0);
        if (stage_done_q && (stage_done_q_stage == STAGE_W'(t))) begin
          own_ok = own_ok && (ptr_copy_q[l][t] == (L_MAX'(1) << l));
        end
        lineage_ok = lineage_ok && (ptr_copy_q[l][t] == (L_MAX'(1) << origin_q[l][t]));
      end
    end
    // the walk never issues a stage operation in the cycle of a fork, and
    // every stage it writes is below the root
    env_ok = !(free_stage_valid && free_fork_valid)
             && (!free_stage_valid || (32'(free_stage) < NMAX_LOG))
             && (!free_fork_valid || (L_MAX == 1) || (32'(free_fork_parent[0]) < L_MAX));
    for (int l = 1; l < L_MAX; l++) begin
      env_ok = env_ok && (!free_fork_valid || (32'(free_fork_parent[l]) < L_MAX));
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
  end

  always_comb begin
    if (rst_n) begin
      f_onehot : assert (onehot_ok);
      f_own : assert (own_ok);
      f_lineage : assert (lineage_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  m_env :
  assume property (@(posedge clk) disable iff (!rst_n) env_ok)
  else sva_fail("m_env");
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) onehot_ok)
  else sva_fail("a_onehot");
  a_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_stage_valid |=> own_ok)
  else sva_fail("a_own");
  a_lineage :
  assert property (@(posedge clk) disable iff (!rst_n) lineage_ok)
  else sva_fail("a_lineage");

`endif

endmodule

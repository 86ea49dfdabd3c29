// =============================================================================
// dzg_polar_list_assign.sv : slot of every surviving candidate
// =============================================================================

module dzg_polar_list_assign
  import dzg_polar_pkg::*;
(
    input  logic [2*L_MAX-1:0]             select_assign_survive,
    output logic [  L_MAX-1:0]             assign_commit_active,
    output logic [  L_MAX-1:0][ L_MAX-1:0] assign_commit_parent_onehot,
    output logic [  L_MAX-1:0][SLOT_W-1:0] assign_commit_parent,
    output logic [  L_MAX-1:0]             assign_commit_bit
);

  localparam int RankW = $clog2(L_MAX + 1);

  // ===========================================================================
  // Keepers, givers and free slots
  // ===========================================================================

  logic [L_MAX-1:0] keep_zero;
  logic [L_MAX-1:0] keep_one;
  logic [L_MAX-1:0] keeper;
  logic [L_MAX-1:0] giver;
  logic [L_MAX-1:0] free;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      keep_zero[l] = select_assign_survive[2*l];
      keep_one[l]  = select_assign_survive[2*l+1];
      keeper[l]    = keep_zero[l] || keep_one[l];
      giver[l]     = keep_zero[l] && keep_one[l];
      free[l]      = !keeper[l];
    end
  end

  // ===========================================================================
  // Giver to free slot
  // ===========================================================================

  // The k-th giver in slot order fills the k-th free slot
  logic [L_MAX-1:0][RankW-1:0] giver_rank;
  logic [L_MAX-1:0][RankW-1:0] free_rank;
  logic [L_MAX-1:0][L_MAX-1:0] take;
  logic [L_MAX-1:0]            taken;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      giver_rank[l] = '0;
      free_rank[l]  = '0;
      for (int m = 0; m < l; m++) begin
        giver_rank[l] += RankW'(giver[m]);
        free_rank[l] += RankW'(free[m]);
      end
    end
    for (int j = 0; j < L_MAX; j++) begin
      for (int g = 0; g < L_MAX; g++) begin
        take[j][g] = free[j] && giver[g] && free_rank[j] == giver_rank[g];
      end
      taken[j] = |take[j];
    end
  end

  // ===========================================================================
  // Parent and bit of every slot
  // ===========================================================================

  // A slot that is neither kept nor taken points at itself with bit 0
  always_comb begin
    for (int j = 0; j < L_MAX; j++) begin
      assign_commit_parent_onehot[j] = taken[j] ? take[j] : L_MAX'(1) << j;
      assign_commit_parent[j] = '0;
      for (int g = 0; g < L_MAX; g++) begin
        if (assign_commit_parent_onehot[j][g]) begin
          assign_commit_parent[j] |= SLOT_W'(g);
        end
      end
      assign_commit_bit[j] = keeper[j] ? !keep_zero[j] : taken[j];
      assign_commit_active[j] = keeper[j] || taken[j];
    end
  end

endmodule

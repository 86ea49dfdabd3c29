// =============================================================================
// dzg_polar_list_rank.sv : candidate order and survivors of a leaf
// =============================================================================

module dzg_polar_list_rank
  import dzg_polar_pkg::*;
#(
    parameter int PAIRS = 1
) (
    // a single-path build has no pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  PAIRS-1:0][  MAG_W:0] gap_rank_gap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  L_MAX-1:0]            path_rank_active,
    input  logic [ LLOG_W-1:0]            path_rank_list_log,
    input  logic [  L_MAX-1:0][LLR_W-1:0] pe_list_leaf_llr,
    output logic [  L_MAX-1:0]            rank_select_hard,
    output logic [  L_MAX-1:0][MAG_W-1:0] rank_select_mag,
    output logic [2*L_MAX-1:0]            rank_select_survive
);

  localparam int Cands = 2 * L_MAX;
  localparam int CountW = $clog2(Cands + 1);
  localparam int GapW = MAG_W + 1;
  localparam int SumW = MAG_W + 3;

  // ===========================================================================
  // Hard decisions and magnitudes
  // ===========================================================================

  logic [L_MAX-1:0]            hard;
  logic [L_MAX-1:0][MAG_W-1:0] mag;
  logic [Cands-1:0][MAG_W-1:0] offset;
  logic [Cands-1:0]            cand_valid;

  // The candidate against the hard decision adds the magnitude, at most
  // LLR_MAX because the stage range is symmetric
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      hard[l] = pe_list_leaf_llr[l][LLR_W-1];
      mag[l] = hard[l] ? MAG_W'(-pe_list_leaf_llr[l]) : pe_list_leaf_llr[l][MAG_W-1:0];
      offset[2*l] = hard[l] ? mag[l] : '0;
      offset[2*l+1] = hard[l] ? '0 : mag[l];
      cand_valid[2*l] = path_rank_active[l];
      cand_valid[2*l+1] = path_rank_active[l];
    end
  end

  assign rank_select_hard = hard;
  assign rank_select_mag  = mag;

  // ===========================================================================
  // Pairwise order
  // ===========================================================================

  // ahead[c][d]: candidate c is ranked before d. Across paths i < j the lower
  // index wins a tie, so c is ahead when offset_c - offset_d <= PM_j - PM_i.
  // Within a path the candidate of the hard decision is ahead, even at a zero
  // magnitude, where it is the lower index.
  logic [Cands-1:0][Cands-1:0] ahead;

  always_comb begin
    int pair;
    ahead = '0;
    pair  = 0;
    for (int i = 0; i < L_MAX; i++) begin
      ahead[2*i][2*i+1] = !hard[i];
      ahead[2*i+1][2*i] = hard[i];
      for (int j = i + 1; j < L_MAX; j++) begin
        for (int u = 0; u < 2; u++) begin
          for (int v = 0; v < 2; v++) begin
            logic signed [SumW-1:0] margin;
            margin = {{(SumW - GapW) {gap_rank_gap[pair][GapW-1]}}, gap_rank_gap[pair]} + SumW'(offset[2*j+v])
                - SumW'(offset[2*i+u]);
            ahead[2*i+u][2*j+v] = !margin[SumW-1];
            ahead[2*j+v][2*i+u] = margin[SumW-1];
          end
        end
        pair++;
      end
    end
  end

  // ===========================================================================
  // Survivors
  // ===========================================================================

  // A candidate survives when fewer than L_job valid candidates are ahead of
  // it. While 2 x active <= L_job that holds for every valid candidate.
  logic [Cands-1:0][CountW-1:0] ahead_count;

  always_comb begin
    for (int d = 0; d < Cands; d++) begin
      ahead_count[d] = '0;
      for (int c = 0; c < Cands; c++) begin
        ahead_count[d] += CountW'(ahead[c][d] && cand_valid[c]);
      end
      rank_select_survive[d] = cand_valid[d] && ((ahead_count[d] >> path_rank_list_log) == '0);
    end
  end

endmodule

// =============================================================================
// dzg_polar_list_select.sv : candidate ranking and survivors of a leaf
// =============================================================================

module dzg_polar_list_select
  import dzg_polar_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          path_select_valid_e1,
    input  logic [  L_MAX-1:0][ PM_W-1:0] path_select_pm,
    input  logic [  L_MAX-1:0]            path_select_active,
    input  logic [ LLOG_W-1:0]            path_select_list_log,
    input  logic [  L_MAX-1:0][LLR_W-1:0] pe_list_leaf_llr,
    output logic                          select_commit_valid_e2,
    output logic [2*L_MAX-1:0]            select_commit_survive_e2,
    output logic [  L_MAX-1:0]            select_commit_hard_e2,
    output logic [  L_MAX-1:0][ PM_W-1:0] select_commit_alt_metric_e2
);

  localparam int Cands = 2 * L_MAX;
  localparam int CountW = $clog2(Cands + 1);

  // ===========================================================================
  // Candidate metrics
  // ===========================================================================

  logic [L_MAX-1:0]            hard;
  logic [L_MAX-1:0][MAG_W-1:0] mag;
  logic [L_MAX-1:0][ PM_W-1:0] alt_metric;
  logic [Cands-1:0][ PM_W-1:0] cand_metric;
  logic [Cands-1:0]            cand_valid;

  // The candidate that agrees with the hard decision keeps PM. The other adds
  // the magnitude, which is never larger than LLR_MAX because the stage range
  // is symmetric.
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      hard[l] = pe_list_leaf_llr[l][LLR_W-1];
      mag[l] = hard[l] ? MAG_W'(-pe_list_leaf_llr[l]) : pe_list_leaf_llr[l][MAG_W-1:0];
      alt_metric[l] = path_select_pm[l] + PM_W'(mag[l]);
      cand_metric[2*l] = hard[l] ? alt_metric[l] : path_select_pm[l];
      cand_metric[2*l+1] = hard[l] ? path_select_pm[l] : alt_metric[l];
      cand_valid[2*l] = path_select_active[l];
      cand_valid[2*l+1] = path_select_active[l];
    end
  end

  // ===========================================================================
  // Pairwise order
  // ===========================================================================

  // ahead[c][d]: candidate c is ranked before d. One comparator serves each
  // pair, and the two candidates of one path need none, because the one that
  // follows the hard decision is ahead even at a zero magnitude.
  logic [Cands-1:0][Cands-1:0] ahead;

  always_comb begin
    ahead = '0;
    for (int c = 0; c < Cands; c++) begin
      for (int d = c + 1; d < Cands; d++) begin
        if (d == c + 1 && c % 2 == 0) begin
          ahead[c][d] = !hard[c/2];
        end else begin
          ahead[c][d] = cand_metric[c] <= cand_metric[d];
        end
        ahead[d][c] = !ahead[c][d];
      end
    end
  end

  // ===========================================================================
  // Survivors
  // ===========================================================================

  // A candidate survives when fewer than L_job valid candidates are ahead of
  // it. While 2 x active <= L_job that holds for every valid candidate.
  logic [Cands-1:0][CountW-1:0] ahead_count;
  logic [Cands-1:0]             survive;

  always_comb begin
    for (int d = 0; d < Cands; d++) begin
      ahead_count[d] = '0;
      for (int c = 0; c < Cands; c++) begin
        ahead_count[d] += CountW'(ahead[c][d] && cand_valid[c]);
      end
      survive[d] = cand_valid[d] && ((ahead_count[d] >> path_select_list_log) == '0);
    end
  end

  // ===========================================================================
  // E2 registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_commit_valid_e2 <= 1'b0;
    end else begin
      select_commit_valid_e2 <= path_select_valid_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (path_select_valid_e1) begin
      select_commit_survive_e2    <= survive;
      select_commit_hard_e2       <= hard;
      select_commit_alt_metric_e2 <= alt_metric;
    end
  end

endmodule

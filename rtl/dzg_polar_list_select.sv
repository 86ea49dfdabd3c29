// =============================================================================
// dzg_polar_list_select.sv : survivors of a leaf, registered for the commit
// =============================================================================

module dzg_polar_list_select
  import dzg_polar_pkg::*;
#(
    parameter int PAIRS = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          path_select_valid_e1,
    input  logic [  PAIRS-1:0][  MAG_W:0] gap_select_gap,
    input  logic [  L_MAX-1:0][ PM_W-1:0] path_select_pm,
    input  logic [  L_MAX-1:0]            path_select_active,
    input  logic [ LLOG_W-1:0]            path_select_list_log,
    input  logic [  L_MAX-1:0][LLR_W-1:0] pe_list_leaf_llr,
    output logic                          select_commit_valid_e2,
    output logic [2*L_MAX-1:0]            select_commit_survive_e2,
    output logic [  L_MAX-1:0]            select_commit_hard_e2,
    output logic [  L_MAX-1:0][ PM_W-1:0] select_commit_alt_metric_e2
);

  // ===========================================================================
  // Candidate order
  // ===========================================================================

  logic [  L_MAX-1:0]            hard;
  logic [  L_MAX-1:0][MAG_W-1:0] mag;
  logic [2*L_MAX-1:0]            survive;
  logic [  L_MAX-1:0][ PM_W-1:0] alt_metric;

  dzg_polar_list_rank #(
      .PAIRS(PAIRS)
  ) u_rank (
      .gap_rank_gap       (gap_select_gap),
      .path_rank_active   (path_select_active),
      .path_rank_list_log (path_select_list_log),
      .pe_list_leaf_llr   (pe_list_leaf_llr),
      .rank_select_hard   (hard),
      .rank_select_mag    (mag),
      .rank_select_survive(survive)
  );

  // metric of the candidate against the hard decision
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      alt_metric[l] = path_select_pm[l] + PM_W'(mag[l]);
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

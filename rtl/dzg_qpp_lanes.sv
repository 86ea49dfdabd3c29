// =============================================================================
// dzg_qpp_lanes.sv : lane row, fold and lanes of one access
// =============================================================================

module dzg_qpp_lanes
  import dzg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic   [NLOG_W-1:0]             job_n_log2,
    input  logic                            access_valid,
    input  logic   [   K_W-1:0]             access_row,
    input  logic   [    NW-1:0][LANE_W-1:0] access_bank,
    output lanes_t                          access_lanes
);

  // ===========================================================================
  // Fold by compares against multiples of ROWS
  // ===========================================================================

  logic   [FOLD_W-1:0] fold;
  logic   [   K_W-1:0] fold_base;
  lanes_t              lanes_next;

  always_comb begin
    fold      = '0;
    fold_base = '0;
    for (int f = 1; f < FOLDS; f++) begin
      if (access_row >= K_W'(f * ROWS)) begin
        fold      = FOLD_W'(f);
        fold_base = K_W'(f * ROWS);
      end
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  always_comb begin
    lanes_next          = '0;
    lanes_next.valid    = access_valid;
    lanes_next.row      = ROW_W'(access_row - fold_base);
    lanes_next.fold     = fold;
    lanes_next.group_en = fold_groups(job_n_log2, fold);
    for (int i = 0; i < NW; i++) begin
      lanes_next.active[i] = i < (1 << job_n_log2);
      lanes_next.lane[i]   = lanes_next.active[i] ? (LANE_W'(fold) << job_n_log2) | access_bank[i]
                                                  : LANE_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_lanes <= '0;
    end else begin
      access_lanes <= lanes_next;
    end
  end

endmodule

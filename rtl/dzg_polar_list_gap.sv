// =============================================================================
// dzg_polar_list_gap.sv : clamped metric gaps between paths
// =============================================================================

module dzg_polar_list_gap
  import dzg_polar_pkg::*;
#(
    parameter int PAIRS = 1
) (
    input  logic                       clk,
    input  logic                       path_gap_en,
    input  logic [L_MAX-1:0][PM_W-1:0] path_gap_pm_next,
    output logic [PAIRS-1:0][ MAG_W:0] gap_rank_gap
);

  localparam int GapW = MAG_W + 1;
  localparam int HighW = PM_W - GapW;

  // a + 1 == b without a carry chain: each bit of b is the bit of a flipped
  // when every lower bit of a is one. The extra top bit keeps a + 1 from
  // wrapping to zero.
  function automatic logic plus_one(input logic [HighW-1:0] a, input logic [HighW-1:0] b);
    logic [HighW:0] wide_a;
    logic [HighW:0] wide_b;
    logic           equal;
    wide_a = {1'b0, a};
    wide_b = {1'b0, b};
    equal  = 1'b1;
    for (int k = 0; k <= HighW; k++) begin
      equal &= wide_b[k] == (wide_a[k] ^ (&(wide_a | ~(HighW + 1)'((1 << k) - 1))));
    end
    return equal;
  endfunction

  // ===========================================================================
  // Gap PM_j - PM_i for i < j, pairs in the order of i, then j
  // ===========================================================================

  // Two candidate offsets differ by at most LLR_MAX, so a gap clamped to
  // [-2^MAG_W, 2^MAG_W - 1] orders them as the full one does. The metrics
  // are split at GapW bits, so that only the low parts are subtracted, and
  // the high parts are compared for equal, one apart or further.
  logic [PAIRS-1:0][GapW-1:0] gap_next;

  always_comb begin
    int pair;
    gap_next = '0;
    pair = 0;
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = i + 1; j < L_MAX; j++) begin
        logic [GapW:0] low_diff;
        logic [HighW-1:0] high_i;
        logic [HighW-1:0] high_j;
        logic high_equal;
        logic high_up;
        logic high_down;
        logic over;
        logic under;
        logic [GapW-1:0] top;
        logic [GapW-1:0] bottom;

        low_diff = {1'b0, path_gap_pm_next[j][GapW-1:0]} - {1'b0, path_gap_pm_next[i][GapW-1:0]};
        high_i = path_gap_pm_next[i][PM_W-1:GapW];
        high_j = path_gap_pm_next[j][PM_W-1:GapW];
        high_equal = high_i == high_j;
        high_up = plus_one(high_i, high_j);
        high_down = plus_one(high_j, high_i);

        // low difference above 2^MAG_W - 1 or below -2^MAG_W
        over = !low_diff[GapW] && low_diff[GapW-1];
        under = low_diff[GapW] && !low_diff[GapW-1];
        top = {1'b0, {(GapW - 1) {1'b1}}};
        bottom = {1'b1, {(GapW - 1) {1'b0}}};

        if (high_equal) begin
          gap_next[pair] = over ? top : under ? bottom : low_diff[GapW-1:0];
        end else if (high_up) begin
          gap_next[pair] = under ? low_diff[GapW-1:0] : top;
        end else if (high_down) begin
          gap_next[pair] = over ? low_diff[GapW-1:0] : bottom;
        end else begin
          gap_next[pair] = (high_j > high_i) ? top : bottom;
        end
        pair++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (path_gap_en) begin
      gap_rank_gap <= gap_next;
    end
  end

endmodule

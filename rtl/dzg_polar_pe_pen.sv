// =============================================================================
// dzg_polar_pe_pen.sv : rate-0 row capture and penalty sums
// =============================================================================

module dzg_polar_pe_pen
  import dzg_polar_pkg::*;
#(
    parameter int SMALL_VALUES = P - 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            op_rate0_valid,
    input  logic                                            op_root,
    input  logic [STAGE_W-1:0]                              op_stage,
    input  logic [  L_MAX-1:0][           P-1:0][LLR_W-1:0] rows_pen_value,
    input  logic [  L_MAX-1:0][SMALL_VALUES-1:0][LLR_W-1:0] small_pen_value,
    output logic [  L_MAX-1:0][       PEN_W-1:0]            pe_list_rate0_pen
);

  localparam int Levels = P_LOG;

  typedef logic [P-1:0][LLR_W-1:0] lanes_t;

  // ===========================================================================
  // X: lanes of the node row
  // ===========================================================================

  // A small node takes its lanes from its own stage's elements, or from the
  // row elements when it is the root. Lanes above its 2^s values are zero,
  // so they add nothing.
  logic   [P-1:0] lane_from_rows;
  lanes_t         lane_from_small[L_MAX];
  lanes_t         lane_value     [L_MAX];

  always_comb begin
    for (int m = 0; m < P; m++) begin
      lane_from_rows[m] = (op_stage >= STAGE_W'(P_LOG)) || (op_root && ((m >> op_stage) == 0));
    end
  end

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      lane_from_small[l] = '0;
      for (int s = 1; s < P_LOG; s++) begin
        for (int m = 0; m < (1 << s); m++) begin
          lane_from_small[l][m] |= {LLR_W{(op_stage == STAGE_W'(s)) && !op_root}}
              & small_pen_value[l][(1<<s)-2+m];
        end
      end
      for (int m = 0; m < P; m++) begin
        lane_value[l][m] = ({LLR_W{lane_from_rows[m]}} & rows_pen_value[l][m])
            | lane_from_small[l][m];
      end
    end
  end

  logic   rate0_valid_e1;
  lanes_t lane_value_e1  [L_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate0_valid_e1 <= 1'b0;
    end else begin
      rate0_valid_e1 <= op_rate0_valid;
    end
  end

  // The lanes are taken in every cycle, to keep an enable off the row
  // elements' path. Only a rate-0 row's lanes reach the sum.
  always_ff @(posedge clk) begin
    lane_value_e1 <= lane_value;
  end

  // ===========================================================================
  // X + 1: negative magnitudes, summed by a balanced tree
  // ===========================================================================

  logic [L_MAX-1:0][PEN_W-1:0] pen_sum;

  for (genvar l = 0; l < L_MAX; l++) begin : gen_slot
    logic [Levels:0][P-1:0][PEN_W-1:0] level_sum;

    always_comb begin
      logic [MAG_W-1:0] magnitude;
      level_sum = '0;
      for (int m = 0; m < P; m++) begin
        magnitude = ~lane_value_e1[l][m][MAG_W-1:0] + MAG_W'(1);
        if (lane_value_e1[l][m][LLR_W-1]) begin
          level_sum[0][m] = PEN_W'(magnitude);
        end
      end
      for (int k = 1; k <= Levels; k++) begin
        for (int m = 0; m < (P >> k); m++) begin
          level_sum[k][m] = level_sum[k-1][2*m] + level_sum[k-1][2*m+1];
        end
      end
    end

    assign pen_sum[l] = level_sum[Levels][0];
  end

  // ===========================================================================
  // X + 2: penalty, zero without a rate-0 row
  // ===========================================================================

  logic [L_MAX-1:0][PEN_W-1:0] pen_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pen_e2 <= '0;
    end else begin
      pen_e2 <= rate0_valid_e1 ? pen_sum : '0;
    end
  end

  assign pe_list_rate0_pen = pen_e2;

endmodule

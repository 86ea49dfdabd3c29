// =============================================================================
// dzg_ldpc_cnu_v2c.sv : V2C, min-sum accumulation and layer records
// =============================================================================

module dzg_ldpc_cnu_v2c
  import dzg_ldpc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ctrl_cnu_valid,
    input  ldpc_edge_t               ctrl_cnu_edge,
    input  ldpc_ctx_t                ctrl_cnu_ctx          [2],
    input  logic       [ WORD_W-1:0] shift_cnu_data,
    input  logic       [  REC_W-1:0] rec_v2c_rd_data,
    output logic                     v2c_upd_push_valid_e3,
    output ldpc_edge_t               v2c_upd_push_edge_e3,
    output logic       [ FIFO_W-1:0] v2c_upd_push_data_e3,
    output logic                     v2c_all_layer_valid_e4,
    output logic       [LAYER_W-1:0] v2c_all_layer_row_e4,
    output logic                     v2c_all_layer_spec_e4,
    output logic                     v2c_upd_parity_bad_e4,
    output logic       [  UPD_W-1:0] v2c_upd_rec_e4,
    output logic       [  REC_W-1:0] v2c_rec_wr_data_e4
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [MAG_W-1:0] MagMax = MAG_W'(V2C_MAX);
  localparam logic [V2C_W-1:0] V2cMin = V2C_W'(-V2C_MAX);

  // ===========================================================================
  // Scaled and offset magnitude
  // ===========================================================================

  localparam int ProductW = MAG_W + ALPHA_W;
  localparam int ScaledW = ProductW - ALPHA_FRAC;

  function automatic logic [C2V_MAG_W-1:0] scale(
      input logic [MAG_W-1:0] mag, input logic [ALPHA_W-1:0] alpha, input logic [BETA_W-1:0] beta);
    logic [ProductW-1:0] product;
    logic [ ScaledW-1:0] scaled;
    logic [ ScaledW-1:0] offset;
    product = ProductW'(mag) * ProductW'(alpha) + ProductW'(1 << (ALPHA_FRAC - 1));
    scaled  = ScaledW'(product >> ALPHA_FRAC);
    offset  = scaled - ScaledW'(beta);
    if (scaled <= ScaledW'(beta)) begin
      scale = '0;
    end else if (offset > ScaledW'(C2V_MAX)) begin
      scale = C2V_MAG_W'(C2V_MAX);
    end else begin
      scale = offset[C2V_MAG_W-1:0];
    end
  endfunction

  // ===========================================================================
  // E2 to E3
  // ===========================================================================

  // Lanes are served in groups, each with its own copy of the edge tag
  localparam int GroupLanes = (Z_MAX < 8) ? Z_MAX : 8;
  localparam int LaneGroups = (Z_MAX + GroupLanes - 1) / GroupLanes;

  // V2C before saturation, with room for a min added or taken off
  localparam int SumW = APP_W + 2;

  logic       e3_valid_q;
  ldpc_edge_t e3_edge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= ctrl_cnu_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_cnu_valid) begin
      e3_edge_q <= ctrl_cnu_edge;
    end
  end

  // ===========================================================================
  // E3 per lane group
  // ===========================================================================

  // One scaling copy per lane, because the product's partial terms would
  // otherwise be shared by every lane of a group
  (* keep *)logic [Z_MAX-1:0][ALPHA_W-1:0] e4_alpha_q;
  (* keep *)logic [Z_MAX-1:0][ BETA_W-1:0] e4_beta_q;

  logic [Z_MAX-1:0][  MAG_W-1:0] min1_q;
  logic [Z_MAX-1:0][  MAG_W-1:0] min2_q;
  logic [Z_MAX-1:0][ EDGE_W-1:0] idx_q;
  logic [Z_MAX-1:0][DEG_MAX-1:0] signs_q;
  logic [Z_MAX-1:0]              parity_q;

  for (genvar group = 0; group < LaneGroups; group++) begin : g_group
    // Kept apart so that synthesis does not merge the copies
    (* keep *)logic               valid_q;
    (* keep *)logic [ EDGE_W-1:0] index_q;
    (* keep *)logic [DEG_MAX-1:0] onehot_q;
    (* keep *)logic               first_q;
    (* keep *)logic               first_iter_q;
    (* keep *)logic               last_q;
    (* keep *)logic [ALPHA_W-1:0] alpha_q;
    (* keep *)logic [ BETA_W-1:0] beta_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= ctrl_cnu_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_cnu_valid) begin
        index_q      <= ctrl_cnu_edge.index;
        onehot_q     <= DEG_MAX'(1) << ctrl_cnu_edge.index;
        first_q      <= ctrl_cnu_edge.first;
        first_iter_q <= ctrl_cnu_edge.first_iter;
        last_q       <= ctrl_cnu_edge.last;
        alpha_q      <= ctrl_cnu_ctx[ctrl_cnu_edge.bank].alpha;
        beta_q       <= ctrl_cnu_ctx[ctrl_cnu_edge.bank].beta;
      end
    end


    for (genvar offset = 0; offset < GroupLanes; offset++) begin : g_lane
      localparam int Lane = group * GroupLanes + offset;

      if (Lane < Z_MAX) begin : g_live
        ldpc_rec_lane_t                  rec;
        ldpc_fifo_lane_t                 entry;
        logic            [    APP_W-1:0] app;
        logic                            c2v_neg;
        logic            [C2V_MAG_W-1:0] c2v_mag;
        logic            [    V2C_W-1:0] v2c;
        logic            [    MAG_W-1:0] v2c_negated;
        logic            [    MAG_W-1:0] mag;
        logic            [    MAG_W-1:0] min1;
        logic            [    MAG_W-1:0] min2;
        logic            [   EDGE_W-1:0] idx;
        logic            [  DEG_MAX-1:0] signs_kept;
        logic            [     SumW-1:0] app_wide;
        logic            [     SumW-1:0] c2v_wide;
        logic            [     SumW-1:0] c2v_carry;
        logic            [     SumW-1:0] min1_wide;
        logic            [     SumW-1:0] min2_wide;
        logic            [     SumW-1:0] min1_above;
        logic            [     SumW-1:0] min1_below;
        logic            [     SumW-1:0] min2_above;
        logic            [     SumW-1:0] min2_below;
        logic                            less_min1;
        logic                            less_min2;

        assign rec = rec_v2c_rd_data[Lane*REC_LANE_W+:REC_LANE_W];
        assign app = shift_cnu_data[Lane*APP_W+:APP_W];

        // old C2V, its sign the product sign without this edge's own
        assign c2v_neg = !first_iter_q && (rec.sign ^ (|(rec.signs & onehot_q)));
        assign c2v_mag = first_iter_q ? '0 : ((rec.idx == index_q) ? rec.m2 : rec.m1);

        dzg_ldpc_cnu_add u_v2c (
            .add_value(app),
            .add_minus(!c2v_neg),
            .add_mag  (c2v_mag),
            .add_sum  (v2c)
        );

        // The negated sum is formed beside the sum. A saturated or folded
        // result reads -127.
        assign v2c_negated = ~app[MAG_W-1:0] + (c2v_neg ? ~MAG_W'(c2v_mag) : MAG_W'(c2v_mag))
            + MAG_W'(c2v_neg ? 2 : 1);
        assign mag = !v2c[V2C_W-1] ? v2c[MAG_W-1:0]
            : (v2c == V2cMin) ? MagMax : v2c_negated[MAG_W-1:0];

        // The compares take the unsaturated V2C, so they do not wait for the
        // sum and its magnitude. Both agree because no min exceeds 127.
        // |V2C| < m holds when V2C - m and -V2C - m are both negative.
        assign app_wide = {{(SumW - APP_W) {app[APP_W-1]}}, app};
        assign c2v_wide = c2v_neg ? SumW'(c2v_mag) : ~SumW'(c2v_mag);
        assign c2v_carry = SumW'(!c2v_neg);
        assign min1_wide = SumW'(min1_q[Lane]);
        assign min2_wide = SumW'(min2_q[Lane]);

        assign min1_above = app_wide + c2v_wide + c2v_carry - min1_wide;
        assign min1_below = app_wide + c2v_wide + c2v_carry + min1_wide - SumW'(1);
        assign min2_above = app_wide + c2v_wide + c2v_carry - min2_wide;
        assign min2_below = app_wide + c2v_wide + c2v_carry + min2_wide - SumW'(1);

        assign less_min1 = min1_above[SumW-1] && !min1_below[SumW-1];
        assign less_min2 = min2_above[SumW-1] && !min2_below[SumW-1];

        // two smallest magnitudes, a tie moves min1 into min2
        always_comb begin
          if (first_q) begin
            min1 = mag;
            min2 = MagMax;
            idx  = index_q;
          end else if (less_min1) begin
            min1 = mag;
            min2 = min1_q[Lane];
            idx  = index_q;
          end else if (less_min2) begin
            min1 = min1_q[Lane];
            min2 = mag;
            idx  = idx_q[Lane];
          end else begin
            min1 = min1_q[Lane];
            min2 = min2_q[Lane];
            idx  = idx_q[Lane];
          end
        end

        assign signs_kept = first_q ? '0 : (signs_q[Lane] & ~onehot_q);

        // Scaling of the record, held from the layer's last edge because the
        // next edge at E3 can belong to the other bank's job
        always_ff @(posedge clk) begin
          if (valid_q && last_q) begin
            e4_alpha_q[Lane] <= alpha_q;
            e4_beta_q[Lane]  <= beta_q;
          end
        end

        always_ff @(posedge clk) begin
          if (valid_q) begin
            min1_q[Lane]   <= min1;
            min2_q[Lane]   <= min2;
            idx_q[Lane]    <= idx;
            signs_q[Lane]  <= signs_kept | (onehot_q & {DEG_MAX{v2c[V2C_W-1]}});
            parity_q[Lane] <= (!first_q && parity_q[Lane]) ^ app[APP_W-1];
          end
        end

        assign entry.hard = app[APP_W-1];
        assign entry.v2c = v2c;
        assign v2c_upd_push_data_e3[Lane*FIFO_LANE_W+:FIFO_LANE_W] = entry;
      end
    end
  end

  assign v2c_upd_push_valid_e3 = e3_valid_q;
  assign v2c_upd_push_edge_e3  = e3_edge_q;

  // ===========================================================================
  // E3 to E4
  // ===========================================================================

  logic               e4_valid_q;
  logic               e4_bank_q;
  logic [LAYER_W-1:0] e4_row_q;
  logic               e4_spec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_valid_q && e3_edge_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (e3_valid_q && e3_edge_q.last) begin
      e4_bank_q <= e3_edge_q.bank;
      e4_row_q  <= e3_edge_q.layer;
      e4_spec_q <= e3_edge_q.spec;
    end
  end

  // ===========================================================================
  // E4 records
  // ===========================================================================

  logic [  Z_W-1:0] e4_z;
  logic [Z_MAX-1:0] e4_parity_live;

  assign e4_z = ctrl_cnu_ctx[e4_bank_q].z;

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_e4
    ldpc_rec_lane_t rec;
    ldpc_upd_lane_t upd;

    assign rec.m1 = scale(min1_q[lane], e4_alpha_q[lane], e4_beta_q[lane]);
    assign rec.m2 = scale(min2_q[lane], e4_alpha_q[lane], e4_beta_q[lane]);
    assign rec.idx = idx_q[lane];
    assign rec.signs = signs_q[lane];
    assign rec.sign = ^signs_q[lane];

    assign upd.m1 = rec.m1;
    assign upd.m2 = rec.m2;
    assign upd.idx = rec.idx;
    assign upd.sign = rec.sign;

    assign v2c_rec_wr_data_e4[lane*REC_LANE_W+:REC_LANE_W] = rec;
    assign v2c_upd_rec_e4[lane*UPD_LANE_W+:UPD_LANE_W] = upd;

    assign e4_parity_live[lane] = parity_q[lane] && (Z_W'(lane) < e4_z);
  end

  assign v2c_all_layer_valid_e4 = e4_valid_q;
  assign v2c_all_layer_row_e4   = e4_row_q;
  assign v2c_all_layer_spec_e4  = e4_spec_q;
  assign v2c_upd_parity_bad_e4  = |e4_parity_live;

endmodule

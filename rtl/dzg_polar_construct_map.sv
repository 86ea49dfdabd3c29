// =============================================================================
// dzg_polar_construct_map.sv : one map buffer, leaf types and rate-0 flags
// =============================================================================

module dzg_polar_construct_map
  import dzg_polar_pkg::*;
  import dzg_polar_table::*;
(
    input logic clk,
    input logic build_map_wr_valid,
    input logic [NMAX_LOG-$clog2(ROW_ENTRIES)-1:0] build_map_wr_row,
    input leaf_type_e [ROW_ENTRIES-1:0] build_map_wr_types,
    input logic [NMAX_LOG-1:1] build_map_wr_rate0_valid,
    input logic [NMAX_LOG-1:1][(ROW_ENTRIES / 2)-1:0] build_map_wr_rate0_flags,
    input logic [LEAF_W-1:0] sched_map_leaf,
    output leaf_type_e map_sched_leaf_type,
    input logic [STAGE_W-1:0] sched_map_node_stage,
    input logic [LEAF_W-2:0] sched_map_node_index,
    output logic map_sched_node_rate0
);

  localparam int LaneW = $clog2(ROW_ENTRIES);
  localparam int Rows = N_MAX / ROW_ENTRIES;
  localparam int RowW = NMAX_LOG - LaneW;

  // ===========================================================================
  // Leaf types, one row of eight per write
  // ===========================================================================

  leaf_type_e [ROW_ENTRIES-1:0] types_q[Rows];

  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      if (build_map_wr_valid && (build_map_wr_row == RowW'(row))) begin
        types_q[row] <= build_map_wr_types;
      end
    end
  end

  assign map_sched_leaf_type = types_q[sched_map_leaf[LEAF_W-1:LaneW]][sched_map_leaf[LaneW-1:0]];

  // ===========================================================================
  // Rate-0 flags, stages 1 to NMAX_LOG - 1
  // ===========================================================================

  // A row of leaves completes 8 >> s nodes of a low stage s. A node of stage
  // s > 3 spans 2^(s-3) rows and is written once, with its last row.
  logic [NMAX_LOG-1:1] stage_rate0;

  for (genvar s = 1; s < NMAX_LOG; s++) begin : g_stage
    localparam int GroupNodes = (s < LaneW) ? (ROW_ENTRIES >> s) : 1;
    localparam int Groups = (N_MAX >> s) / GroupNodes;
    localparam int GroupW = (Groups > 1) ? $clog2(Groups) : 1;
    localparam int NodeW = NMAX_LOG - s;

    logic [    Groups-1:0][GroupNodes-1:0] rate0_q;
    logic [    GroupW-1:0]                 wr_group;
    logic [(N_MAX>>s)-1:0]                 rate0_flat;

    if (s < LaneW) begin : g_low
      assign wr_group = GroupW'(build_map_wr_row);
    end else begin : g_high
      assign wr_group = GroupW'(build_map_wr_row >> (s - LaneW));
    end

    always_ff @(posedge clk) begin
      for (int group = 0; group < Groups; group++) begin
        if (build_map_wr_rate0_valid[s] && (wr_group == GroupW'(group))) begin
          rate0_q[group] <= build_map_wr_rate0_flags[s][GroupNodes-1:0];
        end
      end
    end

    assign rate0_flat     = rate0_q;
    assign stage_rate0[s] = rate0_flat[sched_map_node_index[NodeW-1:0]];
  end

  always_comb begin
    map_sched_node_rate0 = 1'b0;
    for (int s = 1; s < NMAX_LOG; s++) begin
      if (sched_map_node_stage == STAGE_W'(s)) map_sched_node_rate0 = stage_rate0[s];
    end
  end

endmodule

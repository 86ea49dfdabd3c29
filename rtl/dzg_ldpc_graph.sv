// =============================================================================
// dzg_ldpc_graph.sv : edge table lookup and shift V mod Z
// =============================================================================

module dzg_ldpc_graph
  import dzg_ldpc_pkg::*;
  import dzg_ldpc_graph_table::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctrl_graph_valid,
    input  ldpc_graph_job_t               ctrl_graph_job,
    input  ldpc_edge_t                    ctrl_graph_edge,
    output logic                          graph_ctrl_valid,
    output ldpc_edge_t                    graph_ctrl_edge,
    input  logic                          ctrl_graph_deg_bg,
    input  logic            [LAYER_W-1:0] ctrl_graph_deg_layer,
    output logic            [ EDGE_W-1:0] graph_ctrl_deg
);

  // V is below 384 and Z at least 2, so subtracting Z << k once for k = 7
  // down to 0 leaves V mod Z. The steps are split 3, 3, 2 over stages 2 to 4.
  localparam int StepTop = 7;
  localparam int StepW = SHIFT_W + StepTop;

  function automatic logic [SHIFT_W-1:0] subtract_step(input logic [SHIFT_W-1:0] value,
                                                       input logic [Z_W-1:0] z, input int k);
    logic [StepW-1:0] divisor;
    divisor = StepW'(z) << k;
    if (StepW'(value) >= divisor) subtract_step = value - divisor[SHIFT_W-1:0];
    else subtract_step = value;
  endfunction

  // ===========================================================================
  // Layer degree
  // ===========================================================================

  assign graph_ctrl_deg = layer_degree(ctrl_graph_deg_bg, ctrl_graph_deg_layer);

  // ===========================================================================
  // Stage 1, table lookup
  // ===========================================================================

  graph_entry_t               table_entry;
  ldpc_edge_t                 edge_lookup;
  logic                       valid_s1;
  ldpc_edge_t                 edge_s1;
  logic         [SHIFT_W-1:0] value_s1;
  logic         [    Z_W-1:0] z_s1;

  always_comb begin
    table_entry = graph_entry(ctrl_graph_job.bg, ctrl_graph_edge.layer, ctrl_graph_edge.index);
    edge_lookup = ctrl_graph_edge;
    edge_lookup.col = table_entry.col;
    edge_lookup.last = table_entry.last;
    edge_lookup.shift = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= ctrl_graph_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_graph_valid) begin
      edge_s1  <= edge_lookup;
      value_s1 <= table_entry.value[ctrl_graph_job.set];
      z_s1     <= ctrl_graph_job.z;
    end
  end

  // ===========================================================================
  // Stage 2, steps 7 to 5
  // ===========================================================================

  logic                     valid_s2;
  ldpc_edge_t               edge_s2;
  logic       [SHIFT_W-1:0] value_s2;
  logic       [    Z_W-1:0] z_s2;
  logic       [SHIFT_W-1:0] reduced_s1;

  always_comb begin
    reduced_s1 = value_s1;
    for (int k = StepTop; k >= 5; k--) reduced_s1 = subtract_step(reduced_s1, z_s1, k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      edge_s2  <= edge_s1;
      value_s2 <= reduced_s1;
      z_s2     <= z_s1;
    end
  end

  // ===========================================================================
  // Stage 3, steps 4 to 2
  // ===========================================================================

  logic                     valid_s3;
  ldpc_edge_t               edge_s3;
  logic       [SHIFT_W-1:0] value_s3;
  logic       [    Z_W-1:0] z_s3;
  logic       [SHIFT_W-1:0] reduced_s2;

  always_comb begin
    reduced_s2 = value_s2;
    for (int k = 4; k >= 2; k--) reduced_s2 = subtract_step(reduced_s2, z_s2, k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      edge_s3  <= edge_s2;
      value_s3 <= reduced_s2;
      z_s3     <= z_s2;
    end
  end

  // ===========================================================================
  // Stage 4, steps 1 and 0
  // ===========================================================================

  logic                     valid_s4;
  ldpc_edge_t               edge_s4;
  logic       [SHIFT_W-1:0] reduced_s3;

  always_comb begin
    reduced_s3 = value_s3;
    for (int k = 1; k >= 0; k--) reduced_s3 = subtract_step(reduced_s3, z_s3, k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      edge_s4       <= edge_s3;
      edge_s4.shift <= reduced_s3;
    end
  end

  assign graph_ctrl_valid = valid_s4;
  assign graph_ctrl_edge  = edge_s4;

endmodule

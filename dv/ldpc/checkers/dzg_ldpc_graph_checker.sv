// =============================================================================
// dzg_ldpc_graph_checker.sv : graph table ranges, latency and shift checks
// =============================================================================

module dzg_ldpc_graph_checker
  import dzg_ldpc_pkg::*;
  import dzg_ldpc_graph_table::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_graph_valid,
    input ldpc_graph_job_t               ctrl_graph_job,
    input ldpc_edge_t                    ctrl_graph_edge,
    input logic                          graph_ctrl_valid,
    input ldpc_edge_t                    graph_ctrl_edge,
    input logic                          ctrl_graph_deg_bg,
    input logic            [LAYER_W-1:0] ctrl_graph_deg_layer,
    input logic            [ EDGE_W-1:0] graph_ctrl_deg
);

  typedef struct packed {
    ldpc_graph_job_t job;
    ldpc_edge_t      edge_in;
  } request_t;

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  function automatic int layers_of(input logic bg);
    return bg ? M_MAX_BG2 : M_MAX_BG1;
  endfunction

  function automatic int cols_of(input logic bg);
    return bg ? KB_BG2 + M_MAX_BG2 : KB_BG1 + M_MAX_BG1;
  endfunction

  // ===========================================================================
  // Requests from ctrl
  // ===========================================================================

  logic in_z_ok;
  logic in_set_ok;
  logic in_edge_ok;

  always_comb begin
    in_z_ok = (ctrl_graph_job.z >= 2) && (int'(ctrl_graph_job.z) <= Z_MAX);
    in_set_ok = ctrl_graph_job.set == set_of_z(ctrl_graph_job.z);
    in_edge_ok = (int'(ctrl_graph_edge.layer) < layers_of(ctrl_graph_job.bg)) &&
        (ctrl_graph_edge.index < layer_degree(ctrl_graph_job.bg, ctrl_graph_edge.layer));
  end

  a_z_range :
  assert property (@(posedge clk) disable iff (!checks_on) ctrl_graph_valid |-> in_z_ok)
  else $error("graph: z %0d outside 2..%0d", $sampled(ctrl_graph_job.z), Z_MAX);

  a_set_of_z :
  assert property (@(posedge clk) disable iff (!checks_on) ctrl_graph_valid |-> in_set_ok)
  else $error("graph: set %0d does not hold z", $sampled(ctrl_graph_job.set));

  a_edge_in_layer :
  assert property (@(posedge clk) disable iff (!checks_on) ctrl_graph_valid |-> in_edge_ok)
  else $error("graph: edge %0d outside its layer", $sampled(ctrl_graph_edge.index));

  // ===========================================================================
  // Layer degree
  // ===========================================================================

  logic deg_layer_ok;
  logic deg_ok;

  always_comb begin
    deg_layer_ok = int'(ctrl_graph_deg_layer) < layers_of(ctrl_graph_deg_bg);
    deg_ok       = (int'(graph_ctrl_deg) >= 3) && (int'(graph_ctrl_deg) <= DEG_MAX);
  end

  a_degree_range :
  assert property (@(posedge clk) disable iff (!checks_on) deg_layer_ok |-> deg_ok)
  else $error("graph: degree %0d outside 3..%0d", $sampled(graph_ctrl_deg), DEG_MAX);

  // ===========================================================================
  // Latency and result
  // ===========================================================================

  logic         [GRAPH_LAT:1] valid_d;
  request_t     [GRAPH_LAT:1] request_d;
  request_t                   request_out;
  /* verilator lint_off UNUSEDSIGNAL */
  graph_entry_t               entry_out;
  /* verilator lint_on UNUSEDSIGNAL */
  int                         value_out;
  int                         shift_expected;
  logic                       last_expected;
  logic                       col_ok;
  logic                       fields_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[GRAPH_LAT-1:1], ctrl_graph_valid};
    end
  end

  always_ff @(posedge clk) begin
    request_d <= {request_d[GRAPH_LAT-1:1], request_t'{ctrl_graph_job, ctrl_graph_edge}};
  end

  // expected edge, modulo allowed here only
  always_comb begin
    request_out = request_d[GRAPH_LAT];
    entry_out =
        graph_entry(request_out.job.bg, request_out.edge_in.layer, request_out.edge_in.index);
    value_out = int'(entry_out.value[request_out.job.set]);
    shift_expected = (request_out.job.z != 0) ? value_out % int'(request_out.job.z) : -1;
    last_expected = int'(request_out.edge_in.index) ==
        int'(layer_degree(request_out.job.bg, request_out.edge_in.layer)) - 1;
    col_ok = int'(graph_ctrl_edge.col) < cols_of(request_out.job.bg);
    fields_ok = (graph_ctrl_edge.bank == request_out.edge_in.bank)
        && (graph_ctrl_edge.layer == request_out.edge_in.layer)
        && (graph_ctrl_edge.index == request_out.edge_in.index)
        && (graph_ctrl_edge.first == request_out.edge_in.first)
        && (graph_ctrl_edge.first_iter == request_out.edge_in.first_iter)
        && (graph_ctrl_edge.spec == request_out.edge_in.spec);
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!checks_on) graph_ctrl_valid == valid_d[GRAPH_LAT])
  else $error("graph: graph_ctrl_valid %b in the wrong cycle", $sampled(graph_ctrl_valid));

  a_col_range :
  assert property (@(posedge clk) disable iff (!checks_on) graph_ctrl_valid |-> col_ok)
  else $error("graph: column %0d past the base graph", $sampled(graph_ctrl_edge.col));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      graph_ctrl_valid |-> graph_ctrl_edge.shift < request_out.job.z)
  else $error("graph: shift %0d not below z", $sampled(graph_ctrl_edge.shift));

  a_shift_value :
  assert property (@(posedge clk) disable iff (!checks_on)
      graph_ctrl_valid |-> int'(graph_ctrl_edge.shift) == shift_expected)
  else $error("graph: shift is not V mod z = %0d", $sampled(shift_expected));

  a_last :
  assert property (@(posedge clk) disable iff (!checks_on)
      graph_ctrl_valid |-> graph_ctrl_edge.last == last_expected)
  else $error("graph: last flag wrong on edge %0d", $sampled(request_out.edge_in.index));

  a_passthrough :
  assert property (@(posedge clk) disable iff (!checks_on) graph_ctrl_valid |-> fields_ok)
  else $error("graph: edge fields changed on the way through");

endmodule

bind dzg_ldpc_graph dzg_ldpc_graph_checker u_graph_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_graph_valid    (ctrl_graph_valid),
    .ctrl_graph_job      (ctrl_graph_job),
    .ctrl_graph_edge     (ctrl_graph_edge),
    .graph_ctrl_valid    (graph_ctrl_valid),
    .graph_ctrl_edge     (graph_ctrl_edge),
    .ctrl_graph_deg_bg   (ctrl_graph_deg_bg),
    .ctrl_graph_deg_layer(ctrl_graph_deg_layer),
    .graph_ctrl_deg      (graph_ctrl_deg)
);

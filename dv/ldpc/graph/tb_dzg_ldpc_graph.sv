// =============================================================================
// tb_dzg_ldpc_graph.sv : graph table and shift against the data file
// =============================================================================

module tb_dzg_ldpc_graph;

  import dzg_ldpc_pkg::*;

  localparam int ResetWait = 4;
  localparam int MaxReports = 10;

  typedef struct {
    logic            valid;
    ldpc_graph_job_t job;
    ldpc_edge_t      edge_in;
  } request_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          ctrl_graph_valid;
  ldpc_graph_job_t               ctrl_graph_job;
  ldpc_edge_t                    ctrl_graph_edge;
  logic                          graph_ctrl_valid;
  ldpc_edge_t                    graph_ctrl_edge;
  logic                          ctrl_graph_deg_bg;
  logic            [LAYER_W-1:0] ctrl_graph_deg_layer;
  logic            [ EDGE_W-1:0] graph_ctrl_deg;

  dzg_ldpc_graph u_dut (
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Expected results from the vector file
  // ===========================================================================

  int degree      [2]   [LAYERS_MAX];
  int layers      [2];
  int set_of_size [int];
  int shift_of    [int];
  bit seen        [int];
  int col_of      [int];
  int edges_total;

  function automatic int entry_key(input int bg, input int layer, input int z, input int col);
    return ((bg * 64 + layer) * 512 + z) * 128 + col;
  endfunction

  function automatic bit read_vectors(input string path);
    int    handle;
    int    count;
    string kind;
    int    bg;
    int    layer;
    int    z;
    int    set;
    int    col;
    int    shift;
    string text;

    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    layers = '{0, 0};
    edges_total = 0;
    while (!$feof(
        handle
    )) begin
      if ($fgets(text, handle) == 0) break;
      if (text.len() < 2 || text[0] == "#") continue;
      kind = text.substr(0, 0);
      if (kind == "D") begin
        count = $sscanf(text, "D %d %d %d", bg, layer, shift);
        if (count != 3) return 1'b0;
        degree[bg][layer] = shift;
        if (layer + 1 > layers[bg]) layers[bg] = layer + 1;
      end else if (kind == "E") begin
        count = $sscanf(text, "E %d %d %d %d %d %d", bg, layer, z, set, col, shift);
        if (count != 6) return 1'b0;
        if (z <= Z_MAX) begin
          set_of_size[z] = set;
          shift_of[entry_key(bg, layer, z, col)] = shift;
          edges_total++;
        end
      end
    end
    $fclose(handle);
    return (edges_total > 0) && (layers[0] > 0) && (layers[1] > 0);
  endfunction

  // ===========================================================================
  // Stimulus, every edge of both graphs at every lifting size
  // ===========================================================================

  request_t requests[$];

  function automatic ldpc_edge_t random_edge();
    return ldpc_edge_t'($bits(ldpc_edge_t)'({$urandom, $urandom}));
  endfunction

  function automatic void build_requests();
    foreach (set_of_size[z]) begin
      for (int bg = 0; bg < 2; bg++) begin
        for (int layer = 0; layer < layers[bg]; layer++) begin
          for (int index = 0; index < degree[bg][layer]; index++) begin
            request_t request;
            request.valid         = 1'b1;
            request.job.bg        = bg[0];
            request.job.set       = SET_W'(set_of_size[z]);
            request.job.z         = Z_W'(z);
            request.edge_in       = random_edge();
            request.edge_in.layer = LAYER_W'(layer);
            request.edge_in.index = EDGE_W'(index);
            requests.push_back(request);
          end
        end
      end
    end
    requests.shuffle();
  endfunction

  // ===========================================================================
  // Drive and check, inputs and outputs at the falling edge
  // ===========================================================================

  request_t expect_at        [int];
  int       sent;
  int       checked;
  int       errors;
  int       cycle;
  int       degree_checks;
  logic     deg_bg_driven;
  int       deg_layer_driven;

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReports) $display("cycle %0d: %s", cycle, text);
  endtask

  task automatic drive_idle();
    ctrl_graph_valid = 1'b0;
    ctrl_graph_job   = ldpc_graph_job_t'($bits(ldpc_graph_job_t)'($urandom));
    ctrl_graph_edge  = random_edge();
  endtask

  task automatic check_edge(input request_t request);
    int bg;
    int layer;
    int index;
    int z;
    int key;
    int order_key;

    bg    = int'(request.job.bg);
    layer = int'(request.edge_in.layer);
    index = int'(request.edge_in.index);
    z     = int'(request.job.z);
    key   = entry_key(bg, layer, z, int'(graph_ctrl_edge.col));

    if (!shift_of.exists(key)) begin
      report($sformatf(
             "BG%0d layer %0d edge %0d: column %0d not in the layer",
             bg + 1,
             layer,
             index,
             graph_ctrl_edge.col
             ));
    end else if (seen.exists(key)) begin
      report($sformatf(
             "BG%0d layer %0d z %0d: column %0d given twice", bg + 1, layer, z, graph_ctrl_edge.col
             ));
    end else begin
      seen[key] = 1'b1;
      if (int'(graph_ctrl_edge.shift) != shift_of[key]) begin
        report($sformatf(
               "BG%0d layer %0d column %0d z %0d: shift %0d, expected %0d",
               bg + 1,
               layer,
               graph_ctrl_edge.col,
               z,
               graph_ctrl_edge.shift,
               shift_of[key]
               ));
      end
    end

    // the order of a layer is the same at every lifting size
    order_key = (bg * 64 + layer) * 32 + index;
    if (!col_of.exists(order_key)) col_of[order_key] = int'(graph_ctrl_edge.col);
    else if (col_of[order_key] != int'(graph_ctrl_edge.col)) begin
      report($sformatf(
             "BG%0d layer %0d edge %0d: column %0d, earlier %0d",
             bg + 1,
             layer,
             index,
             graph_ctrl_edge.col,
             col_of[order_key]
             ));
    end

    if (graph_ctrl_edge.last != (index == degree[bg][layer] - 1)) begin
      report($sformatf(
             "BG%0d layer %0d edge %0d: last %b", bg + 1, layer, index, graph_ctrl_edge.last));
    end
    if ((graph_ctrl_edge.bank != request.edge_in.bank)
        || (graph_ctrl_edge.layer != request.edge_in.layer)
        || (graph_ctrl_edge.index != request.edge_in.index)
        || (graph_ctrl_edge.first != request.edge_in.first)
        || (graph_ctrl_edge.first_iter != request.edge_in.first_iter)
        || (graph_ctrl_edge.spec != request.edge_in.spec)) begin
      report("edge fields changed on the way through");
    end
  endtask

  task automatic check_outputs();
    if (expect_at.exists(cycle)) begin
      if (graph_ctrl_valid !== 1'b1)
        report($sformatf("graph_ctrl_valid %b, expected 1", graph_ctrl_valid));
      else check_edge(expect_at[cycle]);
      checked++;
      expect_at.delete(cycle);
    end else if (graph_ctrl_valid !== 1'b0) begin
      report($sformatf("graph_ctrl_valid %b, expected 0", graph_ctrl_valid));
    end

    if (rst_n && (int'(graph_ctrl_deg) != degree[deg_bg_driven][deg_layer_driven])) begin
      report($sformatf(
             "BG%0d layer %0d: degree %0d, expected %0d",
             deg_bg_driven + 1,
             deg_layer_driven,
             graph_ctrl_deg,
             degree[deg_bg_driven][deg_layer_driven]
             ));
    end
    degree_checks++;
  endtask

  task automatic drive_degree();
    deg_bg_driven        = 1'($urandom_range(1));
    deg_layer_driven     = $urandom_range(layers[deg_bg_driven] - 1);
    ctrl_graph_deg_bg    = deg_bg_driven;
    ctrl_graph_deg_layer = LAYER_W'(deg_layer_driven);
  endtask

  initial begin
    string name;
    string path;
    string reason;

    if (!$value$plusargs("TEST=%s", name)) name = "ldpc_graph";
    reason = "";
    if (!$value$plusargs("vectors=%s", path) || !read_vectors(path)) begin
      $error("TEST %s FAIL: vector file missing or malformed (+vectors=%s)", name, path);
      $finish;
    end
    build_requests();
    $display("%0d lifting sizes, %0d edges", set_of_size.size(), requests.size());

    errors        = 0;
    sent          = 0;
    checked       = 0;
    cycle         = 0;
    degree_checks = 0;
    rst_n         = 1'b0;
    drive_idle();
    drive_degree();
    repeat (ResetWait) @(negedge clk);
    rst_n = 1'b1;

    while (requests.size() > 0 || expect_at.size() > 0) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_degree();
      if (requests.size() > 0 && $urandom_range(3) != 0) begin
        automatic request_t request = requests.pop_front();
        ctrl_graph_valid = 1'b1;
        ctrl_graph_job = request.job;
        ctrl_graph_edge = request.edge_in;
        expect_at[cycle+GRAPH_LAT] = request;
        sent++;
      end else begin
        drive_idle();
      end
    end

    repeat (2 * GRAPH_LAT) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end

    if (errors != 0) begin
      reason = $sformatf("%0d mismatches in %0d edges", errors, checked);
    end else if (checked != sent || sent == 0) begin
      reason = $sformatf("%0d edges sent, %0d checked", sent, checked);
    end else if (seen.size() != edges_total) begin
      reason = $sformatf("%0d of %0d table entries given", seen.size(), edges_total);
    end

    if (reason.len() == 0) begin
      $display("%0d edges and %0d degrees checked", checked, degree_checks);
      $display("TEST %s PASS", name);
    end else begin
      $error("TEST %s FAIL: %s", name, reason);
    end
    $finish;
  end

endmodule

// =============================================================================
// dzg_ldpc_ctrl_fetch.sv : edge requests to the graph and edge FIFO
// =============================================================================

module dzg_ldpc_ctrl_fetch
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0]              job_fetch_waiting,
    input logic                    job_fetch_start_valid,
    input logic                    job_fetch_start_bank,
    input logic [1:0]              job_fetch_bg,
    input logic [1:0][  SET_W-1:0] job_fetch_set,
    input logic [1:0][    Z_W-1:0] job_fetch_z,
    input logic [1:0][LAYER_W-1:0] job_fetch_m,
    input logic [1:0][ ITER_W-1:0] job_fetch_max_iter,
    input logic [1:0]              job_fetch_stop,

    output logic                          ctrl_graph_valid,
    output ldpc_graph_job_t               ctrl_graph_job,
    output ldpc_edge_t                    ctrl_graph_edge,
    input  logic                          graph_ctrl_valid,
    input  ldpc_edge_t                    graph_ctrl_edge,
    output logic                          ctrl_graph_deg_bg,
    output logic            [LAYER_W-1:0] ctrl_graph_deg_layer,
    input  logic            [ EDGE_W-1:0] graph_ctrl_deg,

    output logic       fetch_issue_valid,
    output ldpc_edge_t fetch_issue_edge,
    output logic       fetch_issue_job_first,
    output logic       fetch_issue_job_last,
    output logic       fetch_issue_iter_end,
    input  logic       issue_fetch_pop,
    input  logic       issue_fetch_flush
);

  // Eight entries cover the six-cycle round trip from a request to the pop
  // that returns its credit, so requests can run at one per cycle.
  localparam int Depth  = 8;
  localparam int PtrW   = $clog2(Depth);
  localparam int CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic job_first;
    logic job_last;
    logic iter_end;
  } side_t;

  typedef struct packed {
    ldpc_edge_t graph;
    side_t      side;
  } entry_t;

  // ===========================================================================
  // Request sequencer
  // ===========================================================================

  logic                req_active_q;
  logic                req_bank_q;
  logic  [LAYER_W-1:0] req_layer_q;
  logic  [ EDGE_W-1:0] req_index_q;
  logic  [ ITER_W-1:0] req_iter_q;
  logic  [        1:0] req_started_q;
  logic  [ CountW-1:0] credit_used_q;

  logic                req_go;
  logic                req_layer_end;
  logic                req_iter_done;
  logic                req_job_last;
  logic                req_pick;
  logic                req_pick_bank;
  side_t               req_side;

  always_comb begin
    req_go        = req_active_q && (credit_used_q < CountW'(Depth)) && !issue_fetch_flush;
    req_layer_end = req_index_q == graph_ctrl_deg - 1'b1;
    req_iter_done = req_layer_end && (req_layer_q == job_fetch_m[req_bank_q] - 1'b1);
    req_job_last  = req_iter_done && (req_iter_q == job_fetch_max_iter[req_bank_q]);

    req_side.job_first = (req_iter_q == ITER_W'(1)) && (req_layer_q == '0) && (req_index_q == '0);
    req_side.job_last  = req_job_last;
    req_side.iter_end  = req_iter_done && !req_job_last && job_fetch_stop[req_bank_q];

    // The next job is taken in the cycle of the last request of the one
    // before, because a one-cycle gap in requests would reach the issue.
    req_pick      = (!req_active_q || (req_go && req_job_last)) && !issue_fetch_flush
                    && |(job_fetch_waiting & ~req_started_q);
    req_pick_bank = !(job_fetch_waiting[0] && !req_started_q[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active_q <= 1'b0;
      req_bank_q   <= 1'b0;
      req_layer_q  <= '0;
      req_index_q  <= '0;
      req_iter_q   <= '0;
    end else if (issue_fetch_flush) begin
      req_active_q <= 1'b0;
    end else if (req_pick) begin
      req_active_q <= 1'b1;
      req_bank_q   <= req_pick_bank;
      req_layer_q  <= '0;
      req_index_q  <= '0;
      req_iter_q   <= ITER_W'(1);
    end else if (req_go) begin
      if (req_job_last) begin
        req_active_q <= 1'b0;
      end else if (req_iter_done) begin
        req_layer_q <= '0;
        req_index_q <= '0;
        req_iter_q  <= req_iter_q + 1'b1;
      end else if (req_layer_end) begin
        req_layer_q <= req_layer_q + 1'b1;
        req_index_q <= '0;
      end else begin
        req_index_q <= req_index_q + 1'b1;
      end
    end
  end

  // A flush drops every fetched edge, so a job that was already being fetched
  // behind the stopped one is fetched again from its start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_started_q <= '0;
    end else if (issue_fetch_flush) begin
      req_started_q <= '0;
    end else begin
      if (req_pick) req_started_q[req_pick_bank] <= 1'b1;
      if (job_fetch_start_valid) req_started_q[job_fetch_start_bank] <= 1'b0;
    end
  end

  // ===========================================================================
  // Graph request
  // ===========================================================================

  always_comb begin
    ctrl_graph_deg_bg    = job_fetch_bg[req_bank_q];
    ctrl_graph_deg_layer = req_layer_q;

    ctrl_graph_valid   = req_go;
    ctrl_graph_job.bg  = job_fetch_bg[req_bank_q];
    ctrl_graph_job.set = job_fetch_set[req_bank_q];
    ctrl_graph_job.z   = job_fetch_z[req_bank_q];

    ctrl_graph_edge            = '0;
    ctrl_graph_edge.bank       = req_bank_q;
    ctrl_graph_edge.layer      = req_layer_q;
    ctrl_graph_edge.index      = req_index_q;
    ctrl_graph_edge.first      = req_index_q == '0;
    ctrl_graph_edge.first_iter = req_iter_q == ITER_W'(1);
    ctrl_graph_edge.spec       = job_fetch_stop[req_bank_q] && (req_iter_q != ITER_W'(1))
                                 && (req_layer_q == '0);
  end

  // ===========================================================================
  // Side flags beside the graph pipeline
  // ===========================================================================

  logic  [GRAPH_LAT-1:0] side_valid_q;
  side_t [GRAPH_LAT-1:0] side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (issue_fetch_flush) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[GRAPH_LAT-2:0], req_go};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[GRAPH_LAT-2:0], req_side};
  end

  // ===========================================================================
  // Edge FIFO
  // ===========================================================================

  entry_t [ Depth-1:0] fifo_q;
  logic   [  PtrW-1:0] fifo_wr_ptr_q;
  logic   [  PtrW-1:0] fifo_rd_ptr_q;
  logic   [CountW-1:0] fifo_count_q;
  logic                fifo_push;
  logic                fifo_pop;
  entry_t              fifo_front;

  // Results of requests made before a flush are dropped by the side valid bits.
  assign fifo_push = side_valid_q[GRAPH_LAT-1] && graph_ctrl_valid && !issue_fetch_flush;
  assign fifo_pop  = issue_fetch_pop && !issue_fetch_flush;

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_ptr_q].graph <= graph_ctrl_edge;
      fifo_q[fifo_wr_ptr_q].side  <= side_q[GRAPH_LAT-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
      credit_used_q <= '0;
    end else if (issue_fetch_flush) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
      credit_used_q <= '0;
    end else begin
      if (fifo_push) fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      if (fifo_pop) fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      fifo_count_q  <= fifo_count_q + CountW'(fifo_push) - CountW'(fifo_pop);
      credit_used_q <= credit_used_q + CountW'(req_go) - CountW'(fifo_pop);
    end
  end

  always_comb begin
    fifo_front            = fifo_q[fifo_rd_ptr_q];
    fetch_issue_valid     = fifo_count_q != '0;
    fetch_issue_edge      = fifo_front.graph;
    fetch_issue_job_first = fifo_front.side.job_first;
    fetch_issue_job_last  = fifo_front.side.job_last;
    fetch_issue_iter_end  = fifo_front.side.iter_end;
  end

endmodule

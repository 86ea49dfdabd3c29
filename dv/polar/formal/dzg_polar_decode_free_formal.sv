// =============================================================================
// dzg_polar_decode_free_formal.sv : channel bank and map free bound
// =============================================================================

module dzg_polar_decode_free_formal
  import dzg_polar_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           free_job_valid,
    input polar_desc_t                    free_job,
    input leaf_type_e  [       N_MAX-1:0] free_map,
    input logic                           free_load_valid,
    input logic        [       ERR_W-1:0] free_load_err,
    input logic                           free_token_ready,
    input logic                           free_tbuf_free
);

  localparam int LeafCountW = LEAF_W + 1;
  localparam int CostW      = 12;

  // ===========================================================================
  // Walk harness
  // ===========================================================================

  dzg_polar_walk_formal u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (free_job_valid),
      .free_job        (free_job),
      .free_map        (free_map),
      .free_load_valid (free_load_valid),
      .free_load_err   (free_load_err),
      .free_token_ready(free_token_ready),
      .free_tbuf_free  (free_tbuf_free)
  );

  // ===========================================================================
  // Decode time of a map
  // ===========================================================================

  // Operation cycles of the walk from leaf `from` at stage `stage` to the
  // end. A node costs its rows when no node above it is rate-0, and a leaf
  // costs one cycle, three for an information leaf.
  // nodes below a rate-0 node, by stage and index
  function automatic logic [NMAX_LOG-1:0][N_MAX-1:0] hidden_nodes(input leaf_type_e [N_MAX-1:0] map);
    logic [NMAX_LOG-1:0][N_MAX-1:0] frozen;
    logic [NMAX_LOG-1:0][N_MAX-1:0] hidden;
    frozen = '0;
    hidden = '0;
    for (int j = 0; j < N_MAX; j++) frozen[0][j] = map[j] == LEAF_FROZEN;
    for (int s = 1; s < NMAX_LOG; s++) begin
      for (int j = 0; j < (N_MAX >> s); j++) frozen[s][j] = frozen[s-1][2*j] && frozen[s-1][2*j+1];
    end
    for (int s = NMAX_LOG - 2; s >= 0; s--) begin
      for (int j = 0; j < (N_MAX >> s); j++) hidden[s][j] = hidden[s+1][j/2] || frozen[s+1][j/2];
    end
    return hidden;
  endfunction

  function automatic logic [CostW-1:0] walk_cost(input leaf_type_e [N_MAX-1:0] map,
                                                 input logic [LeafCountW-1:0] from,
                                                 input logic [STAGE_W-1:0] stage);
    logic [NMAX_LOG-1:0][N_MAX-1:0] hidden;
    logic [CostW-1:0]               cost;
    int                             rows;
    hidden = hidden_nodes(map);
    cost = '0;
    for (int s = 0; s < NMAX_LOG; s++) begin
      rows = ((1 << s) > P) ? ((1 << s) / P) : 1;
      for (int j = 0; j < (N_MAX >> s); j++) begin
        if (!hidden[s][j] && ((j << s) >= 32'(from)) && (((j << s) != 32'(from)) || (s <= 32'(stage)))) begin
          if (s == 0) cost = cost + ((map[j] == LEAF_INFO) ? CostW'(INFO_LEAF_CYCLES) : CostW'(1));
          else cost = cost + CostW'(rows);
        end
      end
    end
    return cost;
  endfunction

  // ===========================================================================
  // Bank and map held since the decode start
  // ===========================================================================

  // A job can start in the cycle of the previous job's end, so the two
  // latest jobs keep a counter each.
  logic                       decode_start;
  logic                       decode_free;
  logic                       slot_q;
  logic [1:0]                 held_q;
  logic [1:0][CostW-1:0]      count_q;
  logic [1:0][CostW-1:0]      bound_q;
  logic [CostW-1:0]           start_bound;

  assign decode_start = u_walk.job_start;
  assign decode_free  = u_walk.job_end && u_walk.bank_free_valid && u_walk.map_free_valid;
  assign start_bound  = walk_cost(u_walk.map_q, '0, STAGE_W'(NMAX_LOG - 1)) + CostW'(JOB_END_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q  <= 1'b0;
      held_q  <= '0;
      count_q <= '0;
      bound_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (held_q[e]) count_q[e] <= count_q[e] + 1'b1;
      end
      if (decode_free) held_q[slot_q] <= 1'b0;
      if (decode_start) begin
        slot_q           <= !slot_q;
        held_q[!slot_q]  <= 1'b1;
        count_q[!slot_q] <= CostW'(1);
        bound_q[!slot_q] <= start_bound;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic decode_bound_ok;

  always_comb begin
    decode_bound_ok = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if (held_q[e]) decode_bound_ok = decode_bound_ok && (count_q[e] <= bound_q[e]);
    end
  end

  // ===========================================================================
  // Helpers for the induction
  // ===========================================================================

  logic                           decode_ok;
  logic [NMAX_LOG-1:0][N_MAX-1:0] walk_hidden;

  always_comb begin
    walk_hidden = hidden_nodes(u_walk.map_q);
    decode_ok = !held_q[!slot_q] && (held_q[slot_q] == u_walk.in_job_q)
                && (!u_walk.job_end || (u_walk.bank_free_valid && u_walk.map_free_valid));
    if (held_q[slot_q]) begin
      decode_ok = decode_ok && (count_q[slot_q] == u_walk.cycles_q);
      if (u_walk.end_count_q != '0) begin
        decode_ok = decode_ok && (bound_q[slot_q] == u_walk.cost_q + CostW'(JOB_END_CYCLES));
      end else if (!decode_start) begin
        // the walk never stands inside a rate-0 node
        for (int t = 0; t < NMAX_LOG; t++) begin
          if (u_walk.next_stage_q == STAGE_W'(t)) begin
            decode_ok = decode_ok && !walk_hidden[t][LEAF_W'(u_walk.next_leaf_q >> t)];
          end
        end
        decode_ok = decode_ok
                    && (bound_q[slot_q] + (u_walk.op_valid ? CostW'(u_walk.op.row) : '0)
                        == u_walk.cost_q + CostW'(JOB_END_CYCLES)
                           + walk_cost(u_walk.map_q, u_walk.next_leaf_q, u_walk.next_stage_q));
      end
    end
  end

`ifdef FORMAL

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      f_decode_bound : assert (decode_bound_ok);
      f_inv_decode : assert (decode_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int frees = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) if (rst_n && decode_free) frees <= frees + 1;

  a_decode_bound :
  assert property (@(posedge clk) disable iff (!rst_n) decode_bound_ok)
  else sva_fail("a_decode_bound");
  a_inv_decode :
  assert property (@(posedge clk) disable iff (!rst_n) decode_ok)
  else sva_fail("a_inv_decode");

`endif

endmodule

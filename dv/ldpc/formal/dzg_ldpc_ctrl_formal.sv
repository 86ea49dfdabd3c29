// =============================================================================
// dzg_ldpc_ctrl_formal.sv : LDPC ctrl harness with abstract neighbours
// =============================================================================

module dzg_ldpc_ctrl_formal
  import dzg_ldpc_pkg::*;
#(
    parameter bit GRAPH_REAL   = 1'b0,
    parameter int M_LIMIT      = 4,
    parameter int ITER_LIMIT   = 2,
    parameter int DEG_LIMIT    = 4,
    parameter int FLIGHT_DEPTH = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // descriptors
    input  logic                                  free_desc_valid,
    input  ldpc_desc_t                            free_desc,
    // abstract graph, the degree table is constant
    input  logic       [    1:0][M_LIMIT-1:0][EDGE_W-1:0] free_deg_table,
    input  logic       [  COL_W-1:0]              free_col,
    input  logic       [SHIFT_W-1:0]              free_shift,
    // abstract cnu
    input  logic                                  free_write_go,
    input  logic       [SHIFT_W-1:0]              free_write_shift,
    input  logic                                  free_layer_ok,
    // egress
    input  logic                                  free_egress_ready,
    // column watched by the scoreboard lemmas
    input  logic                                  free_watch_bank,
    input  logic       [  COL_W-1:0]              free_watch_col
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int FLIGHT_PTR_W = $clog2(FLIGHT_DEPTH);
  localparam int FLIGHT_CNT_W = FLIGHT_PTR_W + 1;
  localparam int SHADOW_DEPTH = 4;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);
  localparam int SHADOW_CNT_W = SHADOW_PTR_W + 1;
  localparam int EDGE_CNT_W   = $clog2(EDGES_INFLIGHT + 1);
  localparam int LAYER_CNT_W  = $clog2(LAYERS_INFLIGHT + 1);

  localparam logic [2:0] SLOT_FREE = 3'd0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         ctrl_ingress_desc_ready;
  logic                         ctrl_graph_valid;
  ldpc_graph_job_t              ctrl_graph_job;
  ldpc_edge_t                   ctrl_graph_edge;
  logic                         graph_ctrl_valid;
  ldpc_edge_t                   graph_ctrl_edge;
  logic                         ctrl_graph_deg_bg;
  logic           [LAYER_W-1:0] ctrl_graph_deg_layer;
  logic           [ EDGE_W-1:0] graph_ctrl_deg;
  logic                         ctrl_appmem_early_valid;
  logic                         ctrl_appmem_early_bank;
  logic           [  COL_W-1:0] ctrl_appmem_early_col;
  logic                         ctrl_appmem_rd_valid;
  logic                         ctrl_appmem_rd_bank;
  logic           [  COL_W-1:0] ctrl_appmem_rd_col;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         ctrl_shift_valid;
  logic           [SHIFT_W-1:0] ctrl_shift_delta;
  logic           [    Z_W-1:0] ctrl_shift_z;
  ldpc_ctx_t                    ctrl_cnu_ctx          [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         ctrl_cnu_early_valid;
  ldpc_edge_t                   ctrl_cnu_early_edge;
  logic                         ctrl_cnu_valid;
  ldpc_edge_t                   ctrl_cnu_edge;
  logic                         ctrl_cnu_verdict_valid;
  logic                         ctrl_cnu_verdict_drop;
  logic                         cnu_ctrl_write_valid;
  ldpc_write_evt_t              cnu_ctrl_write;
  logic                         cnu_ctrl_layer_valid;
  ldpc_layer_evt_t              cnu_ctrl_layer;
  logic                         ctrl_regs_busy;
  logic                         ctrl_egress_valid;
  ldpc_job_end_t                ctrl_egress_job;

  dzg_ldpc_ctrl u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_ctrl_desc_valid(free_desc_valid),
      .ctrl_ingress_desc_ready(ctrl_ingress_desc_ready),
      .ingress_ctrl_desc      (free_desc),
      .ctrl_graph_valid       (ctrl_graph_valid),
      .ctrl_graph_job         (ctrl_graph_job),
      .ctrl_graph_edge        (ctrl_graph_edge),
      .graph_ctrl_valid       (graph_ctrl_valid),
      .graph_ctrl_edge        (graph_ctrl_edge),
      .ctrl_graph_deg_bg      (ctrl_graph_deg_bg),
      .ctrl_graph_deg_layer   (ctrl_graph_deg_layer),
      .graph_ctrl_deg         (graph_ctrl_deg),
      .ctrl_appmem_early_valid(ctrl_appmem_early_valid),
      .ctrl_appmem_early_bank (ctrl_appmem_early_bank),
      .ctrl_appmem_early_col  (ctrl_appmem_early_col),
      .ctrl_appmem_rd_valid   (ctrl_appmem_rd_valid),
      .ctrl_appmem_rd_bank    (ctrl_appmem_rd_bank),
      .ctrl_appmem_rd_col     (ctrl_appmem_rd_col),
      .ctrl_shift_valid       (ctrl_shift_valid),
      .ctrl_shift_delta       (ctrl_shift_delta),
      .ctrl_shift_z           (ctrl_shift_z),
      .ctrl_cnu_early_valid   (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge    (ctrl_cnu_early_edge),
      .ctrl_cnu_valid         (ctrl_cnu_valid),
      .ctrl_cnu_edge          (ctrl_cnu_edge),
      .ctrl_cnu_ctx           (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid (ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop  (ctrl_cnu_verdict_drop),
      .cnu_ctrl_write_valid   (cnu_ctrl_write_valid),
      .cnu_ctrl_write         (cnu_ctrl_write),
      .cnu_ctrl_layer_valid   (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer         (cnu_ctrl_layer),
      .ctrl_egress_valid      (ctrl_egress_valid),
      .egress_ctrl_ready      (free_egress_ready),
      .ctrl_egress_job        (ctrl_egress_job),
      .ctrl_regs_busy         (ctrl_regs_busy)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  // ===========================================================================
  // Legal descriptors
  // ===========================================================================

  function automatic logic z_legal(input logic [Z_W-1:0] z);
    logic [Z_W-1:0] odd;
    odd = z;
    for (int i = 0; i < Z_W - 1; i++) begin
      if ((odd != '0) && !odd[0]) odd = odd >> 1;
    end
    return (z >= Z_W'(2)) && (32'(z) <= Z_MAX) && (odd <= Z_W'(15));
  endfunction

  function automatic logic desc_good_legal(input ldpc_desc_t desc);
    int m_top;
    m_top = desc.bg ? M_MAX_BG2 : M_MAX_BG1;
    if (m_top > M_LIMIT) m_top = M_LIMIT;
    return z_legal(desc.z) && (desc.set == set_of_z(desc.z))
           && (desc.m >= LAYER_W'(M_MIN)) && (32'(desc.m) <= m_top)
           && (desc.max_iter != '0) && (32'(desc.max_iter) <= ITER_LIMIT)
           && (desc.alpha != '0) && (32'(desc.alpha) <= ALPHA_MAX);
  endfunction

  // A good job names a bank that egress has freed; rejected jobs take none
  logic [1:0] bank_held_q;
  logic       accept;
  logic       accept_good;
  logic       egress_take;
  logic       desc_ok;

  assign accept      = free_desc_valid && ctrl_ingress_desc_ready;
  assign accept_good = accept && (free_desc.err == ERR_NONE);
  assign egress_take = ctrl_egress_valid && free_egress_ready;

  always_comb begin
    if (free_desc.err == ERR_NONE) begin
      desc_ok = desc_good_legal(free_desc) && !bank_held_q[free_desc.bank];
    end else begin
      desc_ok = (free_desc.err >= ERR_Z) && (free_desc.err <= ERR_LONG);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_held_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (accept_good && (free_desc.bank == 1'(b))) begin
          bank_held_q[b] <= 1'b1;
        end else if (egress_take && (ctrl_egress_job.err == ERR_NONE)
                     && (ctrl_egress_job.bank == 1'(b))) begin
          bank_held_q[b] <= 1'b0;
        end
      end
    end
  end

  // job fields per bank, as the harness saw them accepted
  logic [1:0]              job_bg_q;
  logic [1:0][LAYER_W-1:0] job_m_q;
  logic [1:0][ ITER_W-1:0] job_max_iter_q;
  logic [1:0]              job_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_bg_q       <= '0;
      job_m_q        <= '0;
      job_max_iter_q <= '0;
      job_stop_q     <= '0;
    end else if (accept_good) begin
      job_bg_q[free_desc.bank]       <= free_desc.bg;
      job_m_q[free_desc.bank]        <= free_desc.m;
      job_max_iter_q[free_desc.bank] <= free_desc.max_iter;
      job_stop_q[free_desc.bank]     <= free_desc.stop;
    end
  end

  // ===========================================================================
  // Graph
  // ===========================================================================

  function automatic logic [EDGE_W-1:0] deg_of(input logic bg, input logic [LAYER_W-1:0] layer);
    logic [EDGE_W-1:0] deg;
    deg = EDGE_W'(3);
    for (int l = 0; l < M_LIMIT; l++) begin
      if (layer == LAYER_W'(l)) deg = free_deg_table[bg][l];
    end
    return deg;
  endfunction

  logic [1:0][M_LIMIT-1:0][EDGE_W-1:0] deg_table_q;
  logic                                table_ok;

  always_ff @(posedge clk) begin
    if (formal_first) deg_table_q <= free_deg_table;
  end

  always_comb begin
    table_ok = formal_first || (free_deg_table == deg_table_q);
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < M_LIMIT; l++) begin
        table_ok = table_ok && (free_deg_table[b][l] >= EDGE_W'(3))
                   && (32'(free_deg_table[b][l]) <= DEG_LIMIT);
      end
    end
  end

  // Valid stages and the column range of the lookups in flight, for the
  // induction helpers
  if (GRAPH_REAL) begin : g_graph
    logic [GRAPH_LAT-1:0] stages_valid;
    logic [GRAPH_LAT-1:0] stages_bank;
    ldpc_edge_t [GRAPH_LAT-1:0] stages_edge;
    logic                 stages_cols_ok;

    assign stages_valid   = '1;
    assign stages_bank    = '0;
    assign stages_edge    = '0;
    assign stages_cols_ok = 1'b1;

    dzg_ldpc_graph u_graph (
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
  end else begin : g_graph
    // Columns and shifts are free at every lookup. Only the degree, which
    // fixes the last flag, has to agree between lookups.
    logic       [GRAPH_LAT-1:0] valid_q;
    ldpc_edge_t [GRAPH_LAT-1:0] edge_q;
    ldpc_edge_t                 lookup;
    logic       [GRAPH_LAT-1:0] stages_valid;
    logic       [GRAPH_LAT-1:0] stages_bank;
    ldpc_edge_t [GRAPH_LAT-1:0] stages_edge;
    logic                       stages_cols_ok;

    always_comb begin
      stages_valid   = valid_q;
      stages_edge    = edge_q;
      stages_cols_ok = 1'b1;
      for (int stage = 0; stage < GRAPH_LAT; stage++) begin
        stages_bank[stage] = edge_q[stage].bank;
        if (valid_q[stage] && (32'(edge_q[stage].col) >= KB_BG1 + M_LIMIT)) stages_cols_ok = 1'b0;
      end
    end

    always_comb begin
      lookup       = ctrl_graph_edge;
      lookup.col   = free_col;
      lookup.shift = free_shift;
      lookup.last  = ctrl_graph_edge.index == deg_of(ctrl_graph_job.bg, ctrl_graph_edge.layer) - 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[GRAPH_LAT-2:0], ctrl_graph_valid};
      end
    end

    always_ff @(posedge clk) begin
      edge_q <= {edge_q[GRAPH_LAT-2:0], lookup};
    end

    assign graph_ctrl_valid = valid_q[GRAPH_LAT-1];
    assign graph_ctrl_edge  = edge_q[GRAPH_LAT-1];
    assign graph_ctrl_deg   = deg_of(ctrl_graph_deg_bg, ctrl_graph_deg_layer);
  end

  logic graph_ok;

  assign graph_ok = GRAPH_REAL || !ctrl_graph_valid
                    || ((32'(free_col) < KB_BG1 + M_LIMIT) && (free_shift < SHIFT_W'(ctrl_graph_job.z)));

  function automatic logic [EDGE_W-1:0] degree(input logic bg, input logic [LAYER_W-1:0] layer);
    if (GRAPH_REAL) return dzg_ldpc_graph_table::layer_degree(bg, layer);
    return deg_of(bg, layer);
  endfunction

  // ===========================================================================
  // Abstract cnu
  // ===========================================================================

  // Edges wait here from E2 to their write event, oldest first. The head is
  // written once its layer's record could be formed (last edge E2 plus 4),
  // a speculative head once the verdict has come, and at any later cycle.
  typedef struct packed {
    logic             bank;
    logic [COL_W-1:0] col;
    logic             last;
    logic             spec;
  } flight_t;

  flight_t [FLIGHT_DEPTH-1:0] flight_q;
  logic    [FLIGHT_PTR_W-1:0] flight_wr_q;
  logic    [FLIGHT_PTR_W-1:0] flight_rd_q;
  logic    [FLIGHT_CNT_W-1:0] flight_count_q;
  flight_t                    flight_head;
  logic                       flight_push;

  logic    [             3:0] formed_delay_q;
  logic    [ LAYER_CNT_W:0]   formed_q;
  logic                       formed_any;
  logic                       verdict_have_q;
  logic                       verdict_drop_q;
  logic                       head_ready;
  logic                       head_drop;

  assign flight_push = ctrl_cnu_valid;
  assign flight_head = flight_q[flight_rd_q];
  assign formed_any  = (formed_q != '0) || formed_delay_q[3];
  assign head_ready  = (flight_count_q != '0) && formed_any && (!flight_head.spec || verdict_have_q);
  assign head_drop   = flight_head.spec && verdict_drop_q;

  always_comb begin
    cnu_ctrl_write_valid         = free_write_go && head_ready;
    cnu_ctrl_write.bank          = flight_head.bank;
    cnu_ctrl_write.col           = flight_head.col;
    cnu_ctrl_write.shift         = free_write_shift;
    cnu_ctrl_write.dropped       = head_drop;
    cnu_ctrl_layer_valid         = cnu_ctrl_write_valid && flight_head.last;
    cnu_ctrl_layer.bank          = flight_head.bank;
    cnu_ctrl_layer.ok            = free_layer_ok && !head_drop;
    cnu_ctrl_layer.dropped       = head_drop;
  end

  always_ff @(posedge clk) begin
    if (flight_push) begin
      flight_q[flight_wr_q] <= '{
          bank: ctrl_cnu_edge.bank,
          col: ctrl_cnu_edge.col,
          last: ctrl_cnu_edge.last,
          spec: ctrl_cnu_edge.spec
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_wr_q    <= '0;
      flight_rd_q    <= '0;
      flight_count_q <= '0;
      formed_delay_q <= '0;
      formed_q       <= '0;
      verdict_have_q <= 1'b0;
      verdict_drop_q <= 1'b0;
    end else begin
      if (flight_push) flight_wr_q <= flight_wr_q + 1'b1;
      if (cnu_ctrl_write_valid) flight_rd_q <= flight_rd_q + 1'b1;
      flight_count_q <= flight_count_q + FLIGHT_CNT_W'(flight_push)
                        - FLIGHT_CNT_W'(cnu_ctrl_write_valid);
      formed_delay_q <= {formed_delay_q[2:0], ctrl_cnu_valid && ctrl_cnu_edge.last};
      formed_q <= formed_q + (LAYER_CNT_W + 1)'(formed_delay_q[3])
                  - (LAYER_CNT_W + 1)'(cnu_ctrl_layer_valid);
      if (cnu_ctrl_layer_valid && flight_head.spec) begin
        verdict_have_q <= 1'b0;
        verdict_drop_q <= 1'b0;
      end else if (ctrl_cnu_verdict_valid) begin
        verdict_have_q <= 1'b1;
        verdict_drop_q <= ctrl_cnu_verdict_drop;
      end
    end
  end

  // ===========================================================================
  // Shadow of accepted jobs
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] z_field;
    logic [FIELD_W-1:0] f_field;
    logic [ERR_W-1:0]   err;
    logic               bank;
    logic               bg;
    logic [Z_W-1:0]     z;
    logic [K_W-1:0]     k_prime;
    logic [ITER_W-1:0]  max_iter;
    logic [1:0]         crc_sel;
  } shadow_t;

  shadow_t [SHADOW_DEPTH-1:0] shadow_q;
  logic    [SHADOW_PTR_W-1:0] shadow_wr_q;
  logic    [SHADOW_PTR_W-1:0] shadow_rd_q;
  logic    [SHADOW_CNT_W-1:0] shadow_count_q;
  shadow_t                    shadow_head;
  shadow_t                    shadow_new;

  always_comb begin
    shadow_new          = '0;
    shadow_new.tag      = free_desc.tag;
    shadow_new.z_field  = free_desc.z_field;
    shadow_new.f_field  = free_desc.f_field;
    shadow_new.err      = free_desc.err;
    shadow_new.bank     = free_desc.bank;
    shadow_new.bg       = free_desc.bg;
    shadow_new.z        = free_desc.z;
    shadow_new.k_prime  = free_desc.k_prime;
    shadow_new.max_iter = free_desc.max_iter;
    shadow_new.crc_sel  = free_desc.crc_sel;
    shadow_head         = shadow_q[shadow_rd_q];
  end

  always_ff @(posedge clk) begin
    if (accept) shadow_q[shadow_wr_q] <= shadow_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else begin
      if (accept) shadow_wr_q <= shadow_wr_q + 1'b1;
      if (egress_take) shadow_rd_q <= shadow_rd_q + 1'b1;
      shadow_count_q <= shadow_count_q + SHADOW_CNT_W'(accept) - SHADOW_CNT_W'(egress_take);
    end
  end

  // ===========================================================================
  // Edge sequence at E2
  // ===========================================================================

  // Position the next edge of the issuing job should have
  logic               seq_bank_q;
  logic [ ITER_W-1:0] seq_iter_q;
  logic [LAYER_W-1:0] seq_layer_q;
  logic [ EDGE_W-1:0] seq_index_q;
  logic               seq_started_q;
  logic               seq_stopped_q;
  logic               e2_job_first;
  logic [LAYER_W-1:0] e2_m;
  logic               e2_layer_end;
  logic               e2_iter_end;

  always_comb begin
    e2_job_first = ctrl_cnu_edge.first_iter && (ctrl_cnu_edge.layer == '0)
                   && (ctrl_cnu_edge.index == '0);
    e2_m         = job_m_q[ctrl_cnu_edge.bank];
    e2_layer_end = ctrl_cnu_edge.index == degree(job_bg_q[ctrl_cnu_edge.bank],
                                                 ctrl_cnu_edge.layer) - 1'b1;
    e2_iter_end  = e2_layer_end && (ctrl_cnu_edge.layer == e2_m - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bank_q    <= 1'b0;
      seq_iter_q    <= '0;
      seq_layer_q   <= '0;
      seq_index_q   <= '0;
      seq_started_q <= 1'b0;
      seq_stopped_q <= 1'b0;
    end else begin
      if (u_ctrl.issue_job_flush) seq_stopped_q <= 1'b1;
      else if (u_ctrl.issue_job_valid) seq_stopped_q <= 1'b0;
      if (ctrl_cnu_valid) begin
        seq_bank_q    <= ctrl_cnu_edge.bank;
        seq_started_q <= 1'b1;
        if (e2_job_first) seq_iter_q <= ITER_W'(1);
        if (e2_iter_end) begin
          seq_iter_q  <= (e2_job_first ? ITER_W'(1) : seq_iter_q) + 1'b1;
          seq_layer_q <= '0;
          seq_index_q <= '0;
        end else if (e2_layer_end) begin
          seq_layer_q <= ctrl_cnu_edge.layer + 1'b1;
          seq_index_q <= '0;
        end else begin
          seq_layer_q <= ctrl_cnu_edge.layer;
          seq_index_q <= ctrl_cnu_edge.index + 1'b1;
        end
      end
    end
  end

  // Rotation values are left out of the proof, so the hold check skips them
  function automatic ldpc_job_end_t job_fields(input ldpc_job_end_t job);
    ldpc_job_end_t fields;
    fields     = job;
    fields.rot = '0;
    return fields;
  endfunction

  // Issue history for the one-cycle scoreboard checks
  logic               issue_hist_q;
  logic               issue_bank_hist_q;
  logic [  COL_W-1:0] issue_col_hist_q;
  logic               write_hist_q;
  logic               write_bank_hist_q;
  logic [  COL_W-1:0] write_col_hist_q;
  logic               egress_hold_q;
  ldpc_job_end_t      egress_job_q;
  logic               early_read_hist_q;
  logic               early_bank_hist_q;
  logic [  COL_W-1:0] early_col_hist_q;
  logic               early_tag_hist_q;
  ldpc_edge_t         early_edge_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_hist_q      <= 1'b0;
      issue_bank_hist_q <= 1'b0;
      issue_col_hist_q  <= '0;
      write_hist_q      <= 1'b0;
      write_bank_hist_q <= 1'b0;
      write_col_hist_q  <= '0;
      egress_hold_q     <= 1'b0;
      egress_job_q      <= '0;
      early_read_hist_q <= 1'b0;
      early_bank_hist_q <= 1'b0;
      early_col_hist_q  <= '0;
      early_tag_hist_q  <= 1'b0;
      early_edge_hist_q <= '0;
    end else begin
      issue_hist_q      <= ctrl_appmem_rd_valid;
      issue_bank_hist_q <= ctrl_appmem_rd_bank;
      issue_col_hist_q  <= ctrl_appmem_rd_col;
      write_hist_q      <= cnu_ctrl_write_valid;
      write_bank_hist_q <= cnu_ctrl_write.bank;
      write_col_hist_q  <= cnu_ctrl_write.col;
      egress_hold_q     <= ctrl_egress_valid && !free_egress_ready;
      egress_job_q      <= ctrl_egress_job;
      early_read_hist_q <= ctrl_appmem_early_valid;
      early_bank_hist_q <= ctrl_appmem_early_bank;
      early_col_hist_q  <= ctrl_appmem_early_col;
      early_tag_hist_q  <= ctrl_cnu_early_valid;
      early_edge_hist_q <= ctrl_cnu_early_edge;
    end
  end

  // Speculative layers at E2 and verdict pulses
  logic [1:0] spec_outstanding_q;
  logic       spec_open_q;
  logic       e2_spec_first;

  assign e2_spec_first = ctrl_cnu_valid && ctrl_cnu_edge.spec && ctrl_cnu_edge.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_outstanding_q <= '0;
      spec_open_q        <= 1'b0;
    end else begin
      spec_outstanding_q <= spec_outstanding_q + 2'(e2_spec_first) - 2'(ctrl_cnu_verdict_valid);
      if (ctrl_cnu_valid && ctrl_cnu_edge.spec) spec_open_q <= !ctrl_cnu_edge.last;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [1:0][COLS-1:0]        pending;
  logic [1:0][(1<<COL_W)-1:0]  pending_pad;
  logic [EDGE_CNT_W-1:0]       edges_inflight;
  logic [LAYER_CNT_W-1:0]      layers_inflight;
  logic [1:0][EDGE_CNT_W-1:0]  edges_out;
  logic [1:0][LAYER_CNT_W-1:0] layers_out;
  logic [1:0][2:0]             slot_state;

  assign pending         = u_ctrl.u_issue.pending_q;
  assign edges_inflight  = u_ctrl.u_issue.edges_inflight_q;
  assign layers_inflight = u_ctrl.u_issue.layers_inflight_q;
  assign edges_out       = u_ctrl.u_job.edges_out_q;
  assign layers_out      = u_ctrl.u_job.layers_out_q;
  assign slot_state      = u_ctrl.u_job.slot_state_q;

  // Balanced adder tree, which the induction handles far better than a chain
  function automatic logic [7:0] ones_of(input logic [(1<<COL_W)-1:0] bits);
    logic [7:0] sum[1<<COL_W];
    for (int i = 0; i < (1 << COL_W); i++) sum[i] = 8'(bits[i]);
    for (int level = COL_W - 1; level >= 0; level--) begin
      for (int i = 0; i < (1 << level); i++) sum[i] = sum[2*i] + sum[2*i+1];
    end
    return sum[0];
  endfunction

  // Column numbers past the last column read as not pending
  always_comb begin
    pending_pad = '0;
    for (int b = 0; b < 2; b++) pending_pad[b][COLS-1:0] = pending[b];
  end

  logic issue_not_pending_ok;
  logic issue_sets_pending_ok;
  logic write_was_pending_ok;
  logic write_clears_pending_ok;
  logic pending_count_ok;
  logic early_read_ok;
  logic early_read_free_ok;
  logic early_tag_ok;
  logic start_empty_ok;
  logic accept_free_ok;
  logic edge_seq_ok;
  logic edge_last_ok;
  logic iter_bounded_ok;
  logic job_whole_layers_ok;
  logic after_stop_ok;
  logic edges_limit_ok;
  logic layers_limit_ok;
  logic edges_per_bank_ok;
  logic layers_per_bank_ok;
  logic edges_full_ok;
  logic flight_room_ok;
  logic flight_count_ok;
  logic spec_layer0_ok;
  logic spec_whole_layer_ok;
  logic one_spec_layer_ok;
  logic verdict_for_spec_ok;
  logic verdict_after_layer_ok;
  logic egress_order_ok;
  logic shadow_room_ok;
  logic egress_hold_ok;
  logic rejected_fields_ok;
  logic good_iterations_ok;
  logic good_drained_ok;
  logic busy_ok;

  always_comb begin
    logic [EDGE_CNT_W:0] pending_ones;
    pending_ones = (EDGE_CNT_W + 1)'(ones_of(pending_pad[0])) + (EDGE_CNT_W + 1)'(ones_of(pending_pad[1]));

    // scoreboard
    issue_not_pending_ok    = !(ctrl_appmem_rd_valid
                                && pending_pad[ctrl_appmem_rd_bank][ctrl_appmem_rd_col]);
    issue_sets_pending_ok   = !(issue_hist_q && !pending_pad[issue_bank_hist_q][issue_col_hist_q]);
    write_was_pending_ok    = !(cnu_ctrl_write_valid
                                && !pending_pad[cnu_ctrl_write.bank][cnu_ctrl_write.col]);
    write_clears_pending_ok = !(write_hist_q && pending_pad[write_bank_hist_q][write_col_hist_q]);
    pending_count_ok        = pending_ones == (EDGE_CNT_W + 1)'(edges_inflight);

    // requests a cycle ahead
    early_read_ok      = !(ctrl_appmem_rd_valid
                           && !(early_read_hist_q && (early_bank_hist_q == ctrl_appmem_rd_bank)
                                && (early_col_hist_q == ctrl_appmem_rd_col)));
    early_read_free_ok = !(early_read_hist_q && pending_pad[early_bank_hist_q][early_col_hist_q]);
    early_tag_ok       = (ctrl_cnu_valid == early_tag_hist_q)
                         && !(ctrl_cnu_valid && (ctrl_cnu_edge != early_edge_hist_q));

    // job start
    start_empty_ok = !(u_ctrl.issue_job_valid && u_ctrl.issue_job_first
                       && ((pending[u_ctrl.issue_job_bank] != '0)
                           || (edges_out[u_ctrl.issue_job_bank] != '0)
                           || (layers_out[u_ctrl.issue_job_bank] != '0)));
    accept_free_ok = !(accept_good && ((slot_state[free_desc.bank] != SLOT_FREE)
                                       || (pending[free_desc.bank] != '0)
                                       || (edges_out[free_desc.bank] != '0)
                                       || (layers_out[free_desc.bank] != '0)));

    // every edge of a layer once per iteration, layers in order
    edge_seq_ok         = !(ctrl_cnu_valid && !e2_job_first
                            && !(seq_started_q && (ctrl_cnu_edge.bank == seq_bank_q)
                                 && (ctrl_cnu_edge.layer == seq_layer_q)
                                 && (ctrl_cnu_edge.index == seq_index_q)
                                 && (ctrl_cnu_edge.first_iter == (seq_iter_q == ITER_W'(1)))));
    edge_last_ok        = !(ctrl_cnu_valid && ((ctrl_cnu_edge.last != e2_layer_end)
                                               || (ctrl_cnu_edge.first
                                                   != (ctrl_cnu_edge.index == '0))));
    iter_bounded_ok     = !(ctrl_cnu_valid && !e2_job_first
                            && (seq_iter_q > job_max_iter_q[ctrl_cnu_edge.bank]));
    job_whole_layers_ok = !(ctrl_cnu_valid && e2_job_first && seq_started_q
                            && (seq_index_q != '0));
    after_stop_ok       = !(u_ctrl.issue_job_valid && seq_stopped_q && !u_ctrl.issue_job_first);

    // in-flight limits
    edges_limit_ok     = 32'(edges_inflight) <= EDGES_INFLIGHT;
    layers_limit_ok    = 32'(layers_inflight) <= LAYERS_INFLIGHT;
    edges_per_bank_ok  = (EDGE_CNT_W + 1)'(edges_out[0]) + (EDGE_CNT_W + 1)'(edges_out[1])
                         == (EDGE_CNT_W + 1)'(edges_inflight);
    layers_per_bank_ok = (LAYER_CNT_W + 1)'(layers_out[0]) + (LAYER_CNT_W + 1)'(layers_out[1])
                         == (LAYER_CNT_W + 1)'(layers_inflight);
    edges_full_ok      = !((32'(edges_inflight) == EDGES_INFLIGHT) && ctrl_appmem_rd_valid);
    flight_room_ok     = !(flight_push && !cnu_ctrl_write_valid
                           && (32'(flight_count_q) == FLIGHT_DEPTH));
    flight_count_ok    = 32'(flight_count_q) + 32'(u_ctrl.u_issue.shift_valid_q)
                         + 32'(u_ctrl.u_issue.cnu_valid_q) == 32'(edges_inflight);

    // speculative layer
    spec_layer0_ok         = !(ctrl_cnu_valid && ctrl_cnu_edge.spec
                               && ((ctrl_cnu_edge.layer != '0) || ctrl_cnu_edge.first_iter
                                   || !job_stop_q[ctrl_cnu_edge.bank]));
    spec_whole_layer_ok    = !(ctrl_cnu_valid && !ctrl_cnu_edge.first
                               && (ctrl_cnu_edge.spec != spec_open_q));
    one_spec_layer_ok      = spec_outstanding_q <= 2'd1;
    verdict_for_spec_ok    = !(ctrl_cnu_verdict_valid && (spec_outstanding_q == '0));
    verdict_after_layer_ok = !(ctrl_cnu_verdict_valid
                               && (spec_open_q || (ctrl_cnu_valid && ctrl_cnu_edge.spec)));

    // job order to egress
    egress_order_ok    = !(egress_take
                           && ((shadow_count_q == '0)
                               || (ctrl_egress_job.tag != shadow_head.tag)
                               || (ctrl_egress_job.err != shadow_head.err)
                               || (ctrl_egress_job.z_field != shadow_head.z_field)
                               || (ctrl_egress_job.f_field != shadow_head.f_field)
                               || (ctrl_egress_job.crc_sel != shadow_head.crc_sel)
                               || ((shadow_head.err == ERR_NONE)
                                   && ((ctrl_egress_job.bank != shadow_head.bank)
                                       || (ctrl_egress_job.bg != shadow_head.bg)
                                       || (ctrl_egress_job.z != shadow_head.z)
                                       || (ctrl_egress_job.k_prime != shadow_head.k_prime)))));
    shadow_room_ok     = !(accept && !egress_take && (32'(shadow_count_q) == SHADOW_DEPTH));
    egress_hold_ok     = !(egress_hold_q && !(ctrl_egress_valid
                                              && (job_fields(ctrl_egress_job)
                                                  == job_fields(egress_job_q))));
    rejected_fields_ok = !(ctrl_egress_valid && (ctrl_egress_job.err != ERR_NONE)
                           && ((ctrl_egress_job.iterations != '0) || ctrl_egress_job.converged));
    good_iterations_ok = !(ctrl_egress_valid && (ctrl_egress_job.err == ERR_NONE)
                           && ((ctrl_egress_job.iterations == '0)
                               || (ctrl_egress_job.iterations > shadow_head.max_iter)));
    good_drained_ok    = !(ctrl_egress_valid && (ctrl_egress_job.err == ERR_NONE)
                           && ((pending[ctrl_egress_job.bank] != '0)
                               || (edges_out[ctrl_egress_job.bank] != '0)
                               || (layers_out[ctrl_egress_job.bank] != '0)));
    busy_ok            = ctrl_regs_busy == (shadow_count_q != '0);
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================

  // The edges in flight are those at E1, at E2 and in the abstract cnu
  localparam int HELD        = FLIGHT_DEPTH + 2;
  localparam int FETCH_DEPTH = 8;
  localparam int FETCH_PTR_W = 3;
  localparam int FETCH_CNT_W = 4;

  logic       [HELD-1:0] held_valid;
  ldpc_edge_t [HELD-1:0] held_edge;
  logic                  head_pending_ok;
  logic                  early_history_ok;
  logic                  edges_full_flag_ok;
  logic                  cols_in_range_ok;

  always_comb begin
    held_valid = '0;
    held_edge  = '0;
    for (int entry = 0; entry < FLIGHT_DEPTH; entry++) begin
      logic [FLIGHT_PTR_W-1:0] age;
      age                   = FLIGHT_PTR_W'(entry) - flight_rd_q;
      held_valid[entry]     = FLIGHT_CNT_W'(age) < flight_count_q;
      held_edge[entry].bank = flight_q[entry].bank;
      held_edge[entry].col  = flight_q[entry].col;
      held_edge[entry].last = flight_q[entry].last;
    end
    held_valid[FLIGHT_DEPTH]     = u_ctrl.u_issue.shift_valid_q;
    held_edge[FLIGHT_DEPTH]      = u_ctrl.u_issue.edge_e1_q;
    held_valid[FLIGHT_DEPTH + 1] = u_ctrl.u_issue.cnu_valid_q;
    held_edge[FLIGHT_DEPTH + 1]  = u_ctrl.u_issue.edge_e2_q;

    cols_in_range_ok = !(u_ctrl.u_issue.head_valid_q
                         && (32'(u_ctrl.u_issue.head_edge_q.col) >= KB_BG1 + M_LIMIT));
    if (!g_graph.stages_cols_ok) cols_in_range_ok = 1'b0;
    for (int entry = 0; entry < FETCH_DEPTH; entry++) begin
      logic [FETCH_PTR_W-1:0] age;
      age = FETCH_PTR_W'(entry) - u_ctrl.u_fetch.fifo_rd_ptr_q;
      if ((FETCH_CNT_W'(age) < u_ctrl.u_fetch.fifo_count_q)
          && (32'(u_ctrl.u_fetch.fifo_q[entry].graph.col) >= KB_BG1 + M_LIMIT)) begin
        cols_in_range_ok = 1'b0;
      end
    end

    head_pending_ok    = !u_ctrl.u_issue.head_valid_q
                         || (u_ctrl.u_issue.head_pending_q
                             == pending_pad[u_ctrl.u_issue.head_edge_q.bank][u_ctrl.u_issue.head_edge_q.col]);
    early_history_ok   = (early_read_hist_q == (u_ctrl.u_issue.head_valid_q
                                                && !u_ctrl.u_issue.head_pending_q))
                         && (early_bank_hist_q == u_ctrl.u_issue.head_edge_q.bank)
                         && (early_col_hist_q == u_ctrl.u_issue.head_edge_q.col);
    edges_full_flag_ok = u_ctrl.u_issue.edges_full_q == (32'(edges_inflight) == EDGES_INFLIGHT);
  end

  // Watched column
  //
  // One column, free but fixed for the whole trace, stands for every column.
  // Its pending bit is set exactly when one edge in flight holds it, which
  // needs no pairwise comparison of the edges in flight.
  logic                     watch_bank_q;
  logic [      COL_W-1:0]   watch_col_q;
  logic [FLIGHT_CNT_W:0]    watch_held;
  logic                     watch_pending;
  logic                     watch_held_ok;
  logic                     watch_issue_ok;
  logic                     watch_write_ok;
  logic                     watch_issued_ok;
  logic                     issued_pending_ok;

  always_ff @(posedge clk) begin
    if (formal_first) begin
      watch_bank_q <= free_watch_bank;
      watch_col_q  <= free_watch_col;
    end
  end

  always_comb begin
    watch_held = '0;
    for (int i = 0; i < HELD; i++) begin
      watch_held += (FLIGHT_CNT_W + 1)'(held_valid[i] && (held_edge[i].bank == watch_bank_q)
                                        && (held_edge[i].col == watch_col_q));
    end
    watch_pending  = pending_pad[watch_bank_q][watch_col_q];
    watch_held_ok  = (watch_held <= (FLIGHT_CNT_W + 1)'(1)) && (watch_pending == (watch_held != '0));
    watch_issue_ok = !(ctrl_appmem_rd_valid && (ctrl_appmem_rd_bank == watch_bank_q)
                       && (ctrl_appmem_rd_col == watch_col_q) && watch_pending);
    watch_write_ok = !(cnu_ctrl_write_valid && (cnu_ctrl_write.bank == watch_bank_q)
                       && (cnu_ctrl_write.col == watch_col_q) && !watch_pending);
    watch_issued_ok = !(u_ctrl.u_issue.shift_valid_q && (u_ctrl.u_issue.edge_e1_q.bank == watch_bank_q)
                        && (u_ctrl.u_issue.edge_e1_q.col == watch_col_q) && !watch_pending)
                      && !(u_ctrl.u_issue.cnu_valid_q && (u_ctrl.u_issue.edge_e2_q.bank == watch_bank_q)
                           && (u_ctrl.u_issue.edge_e2_q.col == watch_col_q) && !watch_pending);

    // the same for every column, which the watched column stands for
    issued_pending_ok = !(u_ctrl.u_issue.shift_valid_q
                          && !pending_pad[u_ctrl.u_issue.edge_e1_q.bank][u_ctrl.u_issue.edge_e1_q.col])
                        && !(u_ctrl.u_issue.cnu_valid_q
                             && !pending_pad[u_ctrl.u_issue.edge_e2_q.bank][u_ctrl.u_issue.edge_e2_q.col]);
  end

  // Columns held by the last edge of a layer, set at issue and cleared by the
  // write, so the layer counters need no sum over the edges in flight
  logic [1:0][(1<<COL_W)-1:0] last_pending_q;
  logic                       watch_last;
  logic                       watch_last_ok;
  logic                       layer_last_ok;
  logic                       last_pending_ok;
  logic                       bank_counts_ok;
  logic                       layers_full_flag_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pending_q <= '0;
    end else begin
      if (cnu_ctrl_write_valid) last_pending_q[cnu_ctrl_write.bank][cnu_ctrl_write.col] <= 1'b0;
      if (ctrl_appmem_rd_valid && u_ctrl.issue_job_layer_last) begin
        last_pending_q[ctrl_appmem_rd_bank][ctrl_appmem_rd_col] <= 1'b1;
      end
    end
  end

  always_comb begin
    logic [1:0][EDGE_CNT_W:0] pending_ones_bank;
    logic [1:0][EDGE_CNT_W:0] last_ones_bank;

    watch_last = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      if (held_valid[i] && (held_edge[i].bank == watch_bank_q) && (held_edge[i].col == watch_col_q)
          && held_edge[i].last) begin
        watch_last = 1'b1;
      end
    end
    watch_last_ok   = (last_pending_q[watch_bank_q][watch_col_q] == watch_last)
                      && !(cnu_ctrl_write_valid && (cnu_ctrl_write.bank == watch_bank_q)
                           && (cnu_ctrl_write.col == watch_col_q) && (cnu_ctrl_layer_valid != watch_last));
    layer_last_ok   = !(cnu_ctrl_write_valid
                        && (cnu_ctrl_layer_valid
                            != last_pending_q[cnu_ctrl_write.bank][cnu_ctrl_write.col]));
    last_pending_ok = (last_pending_q & ~pending_pad) == '0;
    for (int b = 0; b < 2; b++) begin
      for (int c = KB_BG1 + M_LIMIT; c < (1 << COL_W); c++) begin
        if (pending_pad[b][c]) last_pending_ok = 1'b0;
      end
    end

    for (int b = 0; b < 2; b++) begin
      pending_ones_bank[b] = (EDGE_CNT_W + 1)'(ones_of(pending_pad[b]));
      last_ones_bank[b]    = (EDGE_CNT_W + 1)'(ones_of(last_pending_q[b]));
    end
    bank_counts_ok = (32'(pending_ones_bank[0]) == 32'(edges_out[0]))
                     && (32'(pending_ones_bank[1]) == 32'(edges_out[1]))
                     && (32'(last_ones_bank[0]) == 32'(layers_out[0]))
                     && (32'(last_ones_bank[1]) == 32'(layers_out[1]))
                     && (32'(last_ones_bank[0]) + 32'(last_ones_bank[1]) == 32'(layers_inflight));
    layers_full_flag_ok = u_ctrl.u_issue.layers_full_q == (32'(layers_inflight) == LAYERS_INFLIGHT);
  end

  // Job order queue against the harness shadow
  logic order_shadow_ok;

  always_comb begin
    order_shadow_ok = (32'(u_ctrl.u_job.order_count_q) == 32'(shadow_count_q))
                      && (u_ctrl.u_job.order_rd_ptr_q == shadow_rd_q)
                      && (u_ctrl.u_job.order_wr_ptr_q == shadow_wr_q)
                      && (shadow_wr_q - shadow_rd_q == SHADOW_PTR_W'(shadow_count_q))
                      && (32'(shadow_count_q) <= SHADOW_DEPTH)
                      && !(u_ctrl.u_job.order_room_q && (32'(shadow_count_q) == SHADOW_DEPTH));
    for (int entry = 0; entry < SHADOW_DEPTH; entry++) begin
      logic [SHADOW_PTR_W-1:0] age;
      age = SHADOW_PTR_W'(entry) - shadow_rd_q;
      if ((SHADOW_CNT_W'(age) < shadow_count_q)
          && ((u_ctrl.u_job.order_q[entry].tag != shadow_q[entry].tag)
              || (u_ctrl.u_job.order_q[entry].z_field != shadow_q[entry].z_field)
              || (u_ctrl.u_job.order_q[entry].f_field != shadow_q[entry].f_field)
              || (u_ctrl.u_job.order_q[entry].err != shadow_q[entry].err)
              || (u_ctrl.u_job.order_q[entry].bank != shadow_q[entry].bank)
              || (u_ctrl.u_job.order_q[entry].bg != shadow_q[entry].bg)
              || (u_ctrl.u_job.order_q[entry].z != shadow_q[entry].z)
              || (u_ctrl.u_job.order_q[entry].k_prime != shadow_q[entry].k_prime)
              || (u_ctrl.u_job.order_q[entry].crc_sel != shadow_q[entry].crc_sel))) begin
        order_shadow_ok = 1'b0;
      end
    end
  end

  // Bank slots against the edges on their way to issue
  //
  // Items in age order: the head, the edge FIFO, the graph stages and the
  // request sequencer. A bank's items exist only while its slot waits or
  // runs, its first item opens the job and its job_last item ends it.
  localparam int ITEMS = 1 + FETCH_DEPTH + GRAPH_LAT + 1;

  logic [ITEMS-1:0] item_valid;
  logic [ITEMS-1:0] item_bank;
  logic [ITEMS-1:0] item_first;
  logic [ITEMS-1:0] item_last;
  logic             slots_ok;

  always_comb begin
    item_valid = '0;
    item_bank  = '0;
    item_first = '0;
    item_last  = '0;

    item_valid[0] = u_ctrl.u_issue.head_valid_q;
    item_bank[0]  = u_ctrl.u_issue.head_edge_q.bank;
    item_first[0] = u_ctrl.u_issue.head_job_first_q;
    item_last[0]  = u_ctrl.u_issue.head_job_last_q;
    for (int age = 0; age < FETCH_DEPTH; age++) begin
      logic [FETCH_PTR_W-1:0] entry;
      entry               = u_ctrl.u_fetch.fifo_rd_ptr_q + FETCH_PTR_W'(age);
      item_valid[1 + age] = FETCH_CNT_W'(age) < u_ctrl.u_fetch.fifo_count_q;
      item_bank[1 + age]  = u_ctrl.u_fetch.fifo_q[entry].graph.bank;
      item_first[1 + age] = u_ctrl.u_fetch.fifo_q[entry].side.job_first;
      item_last[1 + age]  = u_ctrl.u_fetch.fifo_q[entry].side.job_last;
    end
    for (int stage = 0; stage < GRAPH_LAT; stage++) begin
      int pos;
      pos             = 1 + FETCH_DEPTH + (GRAPH_LAT - 1 - stage);
      item_valid[pos] = u_ctrl.u_fetch.side_valid_q[stage];
      item_bank[pos]  = g_graph.stages_bank[stage];
      item_first[pos] = u_ctrl.u_fetch.side_q[stage].job_first;
      item_last[pos]  = u_ctrl.u_fetch.side_q[stage].job_last;
    end
    item_valid[ITEMS-1] = u_ctrl.u_fetch.req_active_q;
    item_bank[ITEMS-1]  = u_ctrl.u_fetch.req_bank_q;
    item_first[ITEMS-1] = u_ctrl.u_fetch.req_side.job_first;

    // the sequencer stays inside its job
    slots_ok = !u_ctrl.u_fetch.req_active_q
               || ((u_ctrl.u_fetch.req_index_q < u_ctrl.graph_ctrl_deg)
                   && (u_ctrl.u_fetch.req_layer_q < u_ctrl.u_job.slot_m_q[u_ctrl.u_fetch.req_bank_q])
                   && (u_ctrl.u_fetch.req_iter_q != '0)
                   && (u_ctrl.u_fetch.req_iter_q
                       <= u_ctrl.u_job.slot_max_iter_q[u_ctrl.u_fetch.req_bank_q]));
    for (int b = 0; b < 2; b++) begin
      logic running;
      logic idle_slot;
      logic older;
      running   = (slot_state[b] == 3'd1) || (slot_state[b] == 3'd2);
      idle_slot = (slot_state[b] == 3'd0) || (slot_state[b] == 3'd1) || (slot_state[b] == 3'd4);
      if ((slot_state[b] > 3'd4) || (bank_held_q[b] != (slot_state[b] != SLOT_FREE))) slots_ok = 1'b0;
      if (bank_held_q[b] && ((u_ctrl.u_job.slot_m_q[b] < LAYER_W'(M_MIN))
                             || (u_ctrl.u_job.slot_max_iter_q[b] == '0))) begin
        slots_ok = 1'b0;
      end
      if (idle_slot && ((pending_pad[b] != '0) || (edges_out[b] != '0) || (layers_out[b] != '0))) begin
        slots_ok = 1'b0;
      end
      older = 1'b0;
      for (int j = 0; j < ITEMS; j++) begin
        if (item_valid[j] && (item_bank[j] == 1'(b))) begin
          if (!running || !u_ctrl.u_fetch.req_started_q[b]) slots_ok = 1'b0;
          if ((slot_state[b] == 3'd1) && !item_first[j] && !older) slots_ok = 1'b0;
          if ((slot_state[b] == 3'd2) && item_first[j]) slots_ok = 1'b0;
          for (int i = 0; i < j; i++) begin
            if (item_valid[i] && (item_bank[i] == 1'(b)) && (item_last[i] || item_first[j])) begin
              slots_ok = 1'b0;
            end
          end
          older = 1'b1;
        end
      end
    end
  end

  if (!GRAPH_REAL) begin : g_slots
    always_comb begin
      if (rst_n) f_slots : assert (slots_ok);
    end
  end

  // Edge sequence from the request sequencer to E2
  //
  // Every edge carries its iteration in a harness copy that travels beside
  // it. Adjacent edges of one bank follow each other in the job's order, the
  // oldest edge is the one the E2 sequence expects, and after a stop the
  // oldest edge still to issue opens a job.
  localparam int CHAIN      = 2 + ITEMS;
  localparam int CHAIN_HEAD = 2;

  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [LAYER_W-1:0] layer;
    logic [ EDGE_W-1:0] index;
    logic               first;
    logic               last;
    logic               first_iter;
    logic [ ITER_W-1:0] iter;
    logic               side;
    logic               job_first;
    logic               job_last;
    logic               iter_end;
    logic               spec;
  } link_t;

  logic [GRAPH_LAT-1:0][ITER_W-1:0]   iter_stage_q;
  logic [FETCH_DEPTH-1:0][ITER_W-1:0] iter_fifo_q;
  logic [ITER_W-1:0]                  iter_head_q;
  logic [ITER_W-1:0]                  iter_e1_q;
  logic [ITER_W-1:0]                  iter_e2_q;

  // The job behind E2 is closed once its last edge passed E2 or it stopped
  logic closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b1;
    end else if (u_ctrl.issue_job_flush
                 || (ctrl_cnu_valid && e2_layer_end && (ctrl_cnu_edge.layer == e2_m - 1'b1)
                     && (iter_e2_q == job_max_iter_q[ctrl_cnu_edge.bank]))) begin
      closed_q <= 1'b1;
    end else if (ctrl_cnu_valid && e2_job_first) begin
      closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    iter_stage_q <= {iter_stage_q[GRAPH_LAT-2:0], u_ctrl.u_fetch.req_iter_q};
    if (u_ctrl.u_fetch.fifo_push) begin
      iter_fifo_q[u_ctrl.u_fetch.fifo_wr_ptr_q] <= iter_stage_q[GRAPH_LAT-1];
    end
    if (u_ctrl.u_issue.head_load) iter_head_q <= iter_fifo_q[u_ctrl.u_fetch.fifo_rd_ptr_q];
    if (ctrl_appmem_rd_valid) iter_e1_q <= iter_head_q;
    if (u_ctrl.u_issue.shift_valid_q) iter_e2_q <= iter_e1_q;
  end

  function automatic link_t link_of(input logic valid, input ldpc_edge_t edge_in,
                                    input logic [ITER_W-1:0] iter, input logic side,
                                    input logic job_first, input logic job_last,
                                    input logic iter_end);
    link_t link;
    link.valid      = valid;
    link.bank       = edge_in.bank;
    link.layer      = edge_in.layer;
    link.index      = edge_in.index;
    link.first      = edge_in.first;
    link.last       = edge_in.last;
    link.first_iter = edge_in.first_iter;
    link.iter       = iter;
    link.side       = side;
    link.job_first  = job_first;
    link.job_last   = job_last;
    link.iter_end   = iter_end;
    link.spec       = !side && edge_in.spec;
    return link;
  endfunction

  link_t [CHAIN-1:0] chain;
  logic              chain_ok;
  logic [8:0]        chain_fail;
  logic              chain_seq_ok;
  logic              chain_stop_ok;
  logic              chain_mode_ok;
  logic              chain_spec_ok;
  logic [8:0]        spec_fail;

  always_comb begin
    ldpc_edge_t req_edge;

    chain    = '0;
    chain[0] = link_of(u_ctrl.u_issue.cnu_valid_q, u_ctrl.u_issue.edge_e2_q, iter_e2_q,
                       1'b0, 1'b0, 1'b0, 1'b0);
    chain[1] = link_of(u_ctrl.u_issue.shift_valid_q, u_ctrl.u_issue.edge_e1_q, iter_e1_q,
                       1'b0, 1'b0, 1'b0, 1'b0);
    chain[2] = link_of(u_ctrl.u_issue.head_valid_q, u_ctrl.u_issue.head_edge_q, iter_head_q,
                       1'b1, u_ctrl.u_issue.head_job_first_q, u_ctrl.u_issue.head_job_last_q,
                       u_ctrl.u_issue.head_iter_end_q);
    for (int age = 0; age < FETCH_DEPTH; age++) begin
      logic [FETCH_PTR_W-1:0] entry;
      entry          = u_ctrl.u_fetch.fifo_rd_ptr_q + FETCH_PTR_W'(age);
      chain[3 + age] = link_of(FETCH_CNT_W'(age) < u_ctrl.u_fetch.fifo_count_q,
                               u_ctrl.u_fetch.fifo_q[entry].graph, iter_fifo_q[entry], 1'b1,
                               u_ctrl.u_fetch.fifo_q[entry].side.job_first,
                               u_ctrl.u_fetch.fifo_q[entry].side.job_last,
                               u_ctrl.u_fetch.fifo_q[entry].side.iter_end);
    end
    for (int stage = 0; stage < GRAPH_LAT; stage++) begin
      int pos;
      pos        = 3 + FETCH_DEPTH + (GRAPH_LAT - 1 - stage);
      chain[pos] = link_of(u_ctrl.u_fetch.side_valid_q[stage], g_graph.stages_edge[stage],
                           iter_stage_q[stage], 1'b1, u_ctrl.u_fetch.side_q[stage].job_first,
                           u_ctrl.u_fetch.side_q[stage].job_last,
                           u_ctrl.u_fetch.side_q[stage].iter_end);
    end
    req_edge       = u_ctrl.ctrl_graph_edge;
    req_edge.last  = u_ctrl.u_fetch.req_layer_end;
    chain[CHAIN-1] = link_of(u_ctrl.u_fetch.req_active_q, req_edge, u_ctrl.u_fetch.req_iter_q,
                             1'b1, u_ctrl.u_fetch.req_side.job_first,
                             u_ctrl.u_fetch.req_side.job_last, u_ctrl.u_fetch.req_side.iter_end);

    chain_fail = '0;
    for (int i = 0; i < CHAIN; i++) begin
      logic [LAYER_W-1:0] m;
      logic [ ITER_W-1:0] top;
      logic [ EDGE_W-1:0] deg;
      logic               layer_end;
      logic               job_end;
      logic               found;
      m         = u_ctrl.u_job.slot_m_q[chain[i].bank];
      top       = u_ctrl.u_job.slot_max_iter_q[chain[i].bank];
      deg       = deg_of(u_ctrl.u_job.slot_bg_q[chain[i].bank], chain[i].layer);
      layer_end = chain[i].last && (chain[i].layer == m - 1'b1);
      job_end   = layer_end && (chain[i].iter == top);
      if (chain[i].valid) begin
        if ((chain[i].layer >= m) || (chain[i].index >= deg)
            || (chain[i].last != (chain[i].index == deg - 1'b1))
            || (chain[i].first != (chain[i].index == '0)) || (chain[i].iter == '0)
            || (chain[i].iter > top) || (chain[i].first_iter != (chain[i].iter == ITER_W'(1)))) begin
          chain_fail[0] = 1'b1;
        end
        if (chain[i].side
            && ((chain[i].job_first != ((chain[i].iter == ITER_W'(1)) && (chain[i].layer == '0)
                                        && (chain[i].index == '0)))
                || (chain[i].job_last != job_end)
                || (chain[i].iter_end != (layer_end && !job_end
                                          && u_ctrl.u_job.slot_stop_q[chain[i].bank])))) begin
          chain_fail[1] = 1'b1;
        end
      end
      found = 1'b0;
      for (int j = i + 1; j < CHAIN; j++) begin
        if (chain[i].valid && chain[j].valid && !found) begin
          found = 1'b1;
          if (chain[j].bank == chain[i].bank) begin
            if (job_end) chain_fail[2] = 1'b1;
            else if (!chain[i].last) begin
              if ((chain[j].layer != chain[i].layer) || (chain[j].index != chain[i].index + 1'b1)
                  || (chain[j].iter != chain[i].iter)) chain_fail[3] = 1'b1;
            end else if (!layer_end) begin
              if ((chain[j].layer != chain[i].layer + 1'b1) || (chain[j].index != '0)
                  || (chain[j].iter != chain[i].iter)) chain_fail[4] = 1'b1;
            end else begin
              if ((chain[j].layer != '0) || (chain[j].index != '0)
                  || (chain[j].iter != chain[i].iter + 1'b1)) chain_fail[5] = 1'b1;
            end
          end else if (!((chain[j].iter == ITER_W'(1)) && (chain[j].layer == '0)
                         && (chain[j].index == '0))
                       || !(job_end || (closed_q && (i < CHAIN_HEAD) && chain[i].last))) begin
            // the next job opens at its first edge, after a job end or after
            // the last issued layer of a stopped job
            chain_fail[6] = 1'b1;
          end
        end
      end
      // the youngest edge ends its job, or a stopped job's last issued layer
      if (chain[i].valid && !found && (i != CHAIN - 1) && !job_end
          && !(closed_q && (i < CHAIN_HEAD) && chain[i].last)) begin
        chain_fail[7] = 1'b1;
      end
    end

    // the oldest edge against the E2 sequence, and the first edge after a stop
    chain_seq_ok  = !seq_started_q || (closed_q && (seq_index_q == '0));
    chain_stop_ok = 1'b1;
    begin
      logic found;
      logic found_side;
      logic issued_first;
      issued_first = 1'b0;
      for (int i = 0; i < CHAIN_HEAD; i++) begin
        if (chain[i].valid && (chain[i].iter == ITER_W'(1)) && (chain[i].layer == '0)
            && (chain[i].index == '0)) begin
          issued_first = 1'b1;
        end
      end
      found      = 1'b0;
      found_side = 1'b0;
      for (int i = 0; i < CHAIN; i++) begin
        if (chain[i].valid && !found) begin
          found = 1'b1;
          if (!((chain[i].iter == ITER_W'(1)) && (chain[i].layer == '0) && (chain[i].index == '0))) begin
            chain_seq_ok = seq_started_q && (seq_bank_q == chain[i].bank)
                           && !(closed_q && (i >= CHAIN_HEAD))
                           && (seq_layer_q == chain[i].layer) && (seq_index_q == chain[i].index)
                           && (seq_iter_q == chain[i].iter);
          end else begin
            chain_seq_ok = !seq_started_q || (closed_q && (seq_index_q == '0));
          end
        end
        if (chain[i].valid && chain[i].side && !found_side) begin
          found_side = 1'b1;
          if ((seq_stopped_q || (closed_q && !issued_first)) && !chain[i].job_first) begin
            chain_stop_ok = 1'b0;
          end
        end
      end
    end
    // Position after the last issued edge, against the issue mode: a
    // verdict is awaited at an iteration start or after the speculative
    // layer, which is issued whole.
    begin
      link_t              tail;
      logic               have_tail;
      logic [LAYER_W-1:0] next_layer;
      logic [ EDGE_W-1:0] next_index;
      logic               in_spec;
      logic               at_start;
      logic               after_spec;
      logic               tail_bank;
      logic               tail_first;
      logic               tail_spec;
      logic [        1:0] spec_first;
      logic               spec_live;
      logic [ ITER_W-1:0] next_iter;
      have_tail     = 1'b1;
      tail          = '0;
      spec_fail     = '0;
      if (chain[1].valid) tail = chain[1];
      else if (chain[0].valid) tail = chain[0];
      else have_tail = 1'b0;
      tail_bank  = have_tail ? tail.bank : seq_bank_q;
      tail_first = have_tail ? tail.first_iter : (seq_iter_q == ITER_W'(1));
      next_iter = tail.iter;
      if (!have_tail) begin
        next_layer = seq_started_q ? seq_layer_q : '0;
        next_index = seq_started_q ? seq_index_q : '0;
        next_iter  = seq_iter_q;
      end else if (!tail.last) begin
        next_layer = tail.layer;
        next_index = tail.index + 1'b1;
      end else if (tail.layer != u_ctrl.u_job.slot_m_q[tail.bank] - 1'b1) begin
        next_layer = tail.layer + 1'b1;
        next_index = '0;
      end else begin
        next_layer = '0;
        next_index = '0;
        next_iter  = tail.iter + 1'b1;
      end
      in_spec    = (next_layer == '0) && (next_index != '0);
      at_start   = (next_layer == '0) && (next_index == '0);
      after_spec = (next_layer == LAYER_W'(1)) && (next_index == '0);
      chain_mode_ok = (u_ctrl.u_issue.mode_q != 2'd3)
                      && !((u_ctrl.u_issue.mode_q == 2'd2) && !u_ctrl.u_issue.spec_active_q)
                      && !(u_ctrl.u_issue.spec_done_q
                           && (u_ctrl.u_issue.spec_active_q || (u_ctrl.u_issue.mode_q != 2'd1)))
                      && !(u_ctrl.u_issue.spec_active_q && !in_spec)
                      && !((u_ctrl.u_issue.mode_q == 2'd1) && !u_ctrl.u_issue.spec_active_q
                           && !u_ctrl.u_issue.spec_done_q && !at_start)
                      && !(u_ctrl.u_issue.spec_done_q && !after_spec)
                      && !((u_ctrl.u_issue.mode_q != 2'd0)
                           && (closed_q || (tail_bank != u_ctrl.u_issue.await_bank_q)))
                      && !((u_ctrl.u_issue.spec_active_q || u_ctrl.u_issue.spec_done_q)
                           && tail_first)
                      && !((u_ctrl.u_issue.mode_q != 2'd0)
                           && ((!have_tail && !seq_started_q) || (slot_state[tail_bank] != 3'd2)
                               || !u_ctrl.u_job.slot_stop_q[tail_bank] || (next_iter < ITER_W'(2))
                               || (next_iter > u_ctrl.u_job.slot_max_iter_q[tail_bank])));

      // Speculative marks: layer 0 of a later iteration of a stop job, equal
      // along a layer, and one speculative layer alive from its issue to its
      // verdict pulse.
      tail_spec  = have_tail ? tail.spec : spec_open_q;
      spec_first = 2'd0;
      for (int i = 0; i < CHAIN_HEAD; i++) begin
        if (chain[i].valid && chain[i].spec) begin
          if (chain[i].first) spec_first = spec_first + 2'd1;
          if ((chain[i].layer != '0) || (chain[i].iter < ITER_W'(2))
              || !u_ctrl.u_job.slot_stop_q[chain[i].bank]) begin
            spec_fail[0] = 1'b1;
          end
        end
      end
      if (chain[0].valid && chain[1].valid && !chain[1].first && (chain[0].spec != chain[1].spec)) begin
        spec_fail[1] = 1'b1;
      end
      if (chain[0].valid && !chain[0].first && (chain[0].spec != spec_open_q)) spec_fail[2] = 1'b1;
      if (!chain[0].valid && chain[1].valid && !chain[1].first && (chain[1].spec != spec_open_q)) begin
        spec_fail[3] = 1'b1;
      end
      if (spec_open_q && !(seq_started_q && (seq_layer_q == '0) && (seq_index_q != '0))) begin
        spec_fail[4] = 1'b1;
      end
      if ((next_index != '0) && (tail_spec != u_ctrl.u_issue.spec_active_q)) spec_fail[5] = 1'b1;
      if (u_ctrl.u_issue.spec_active_q && !u_ctrl.u_job.slot_stop_q[tail_bank]) spec_fail[6] = 1'b1;
      spec_live = ((u_ctrl.u_issue.mode_q == 2'd1)
                   && (u_ctrl.u_issue.spec_active_q || u_ctrl.u_issue.spec_done_q))
                  || (u_ctrl.u_issue.mode_q == 2'd2) || u_ctrl.u_issue.pulse_pending_q;
      if ((32'(spec_outstanding_q) + 32'(spec_first) > 1)
          || (spec_live != ((spec_outstanding_q != '0) || (spec_first != '0)))) begin
        spec_fail[7] = 1'b1;
      end
      if ((u_ctrl.u_issue.pulse_pending_q && (u_ctrl.u_issue.mode_q == 2'd1))
          || (!u_ctrl.u_issue.pulse_pending_q && (u_ctrl.u_issue.mode_q == 2'd2))) begin
        spec_fail[8] = 1'b1;
      end
      chain_spec_ok = spec_fail == '0;
    end
    for (int b = 0; b < 2; b++) begin
      if (bank_held_q[b] && ((job_bg_q[b] != u_ctrl.u_job.slot_bg_q[b])
                             || (job_m_q[b] != u_ctrl.u_job.slot_m_q[b])
                             || (job_max_iter_q[b] != u_ctrl.u_job.slot_max_iter_q[b])
                             || (job_stop_q[b] != u_ctrl.u_job.slot_stop_q[b]))) begin
        chain_fail[8] = 1'b1;
      end
    end
    chain_ok = chain_fail == '0;
  end

  if (!GRAPH_REAL) begin : g_chain
    always_comb begin
      if (rst_n) begin
        f_chain : assert (chain_ok);
        f_chain_seq : assert (chain_seq_ok);
        f_chain_stop : assert (chain_stop_ok);
        f_chain_mode : assert (chain_mode_ok);
        f_chain_spec : assert (chain_spec_ok);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_head_pending : assert (head_pending_ok);
      f_early_history : assert (early_history_ok);
      f_edges_full_flag : assert (edges_full_flag_ok);
      f_flight_bound : assert (32'(flight_count_q) <= FLIGHT_DEPTH);
      f_cols_in_range : assert (cols_in_range_ok);
      f_fetch_bound : assert (u_ctrl.u_fetch.fifo_count_q <= FETCH_CNT_W'(FETCH_DEPTH));
      f_fetch_credit : assert (32'(u_ctrl.u_fetch.credit_used_q) == 32'(u_ctrl.u_fetch.fifo_count_q)
                               + 32'($countones(u_ctrl.u_fetch.side_valid_q)));
      f_fetch_credit_bound : assert (32'(u_ctrl.u_fetch.credit_used_q) <= FETCH_DEPTH);
      f_fetch_side : assert ((u_ctrl.u_fetch.side_valid_q & ~g_graph.stages_valid) == '0);
      f_fetch_pointers : assert (u_ctrl.u_fetch.fifo_wr_ptr_q - u_ctrl.u_fetch.fifo_rd_ptr_q
                                 == FETCH_PTR_W'(u_ctrl.u_fetch.fifo_count_q));
      f_flight_pointers : assert (flight_wr_q - flight_rd_q == FLIGHT_PTR_W'(flight_count_q));
      f_watch_held : assert (watch_held_ok);
      f_watch_issue : assert (watch_issue_ok);
      f_watch_write : assert (watch_write_ok);
      f_watch_issued : assert (watch_issued_ok);
      f_issued_pending : assert (issued_pending_ok);
      f_watch_last : assert (watch_last_ok);
      f_layer_last : assert (layer_last_ok);
      f_last_pending : assert (last_pending_ok);
      f_bank_counts : assert (bank_counts_ok);
      f_layers_full_flag : assert (layers_full_flag_ok);
      f_order_shadow : assert (order_shadow_ok);
    end
  end

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_desc_legal : assume (!free_desc_valid || desc_ok);
    m_table : assume (table_ok);
    m_graph : assume (graph_ok);
  end

  always_comb begin
    if (rst_n) begin
      f_issue_not_pending : assert (issue_not_pending_ok);
      f_issue_sets_pending : assert (issue_sets_pending_ok);
      f_write_was_pending : assert (write_was_pending_ok);
      f_write_clears_pending : assert (write_clears_pending_ok);
      f_pending_count : assert (pending_count_ok);
      f_early_read : assert (early_read_ok);
      f_early_read_free : assert (early_read_free_ok);
      f_early_tag : assert (early_tag_ok);
      f_start_empty : assert (start_empty_ok);
      f_accept_free : assert (accept_free_ok);
      f_edge_order : assert (edge_seq_ok);
      f_edge_last : assert (edge_last_ok);
      f_iterations_bounded : assert (iter_bounded_ok);
      f_job_whole_layers : assert (job_whole_layers_ok);
      f_after_stop : assert (after_stop_ok);
      f_edges_limit : assert (edges_limit_ok);
      f_layers_limit : assert (layers_limit_ok);
      f_edges_per_bank : assert (edges_per_bank_ok);
      f_layers_per_bank : assert (layers_per_bank_ok);
      f_edges_full_holds : assert (edges_full_ok);
      f_flight_room : assert (flight_room_ok);
      f_flight_count : assert (flight_count_ok);
      f_spec_layer0 : assert (spec_layer0_ok);
      f_spec_whole_layer : assert (spec_whole_layer_ok);
      f_one_spec_layer : assert (one_spec_layer_ok);
      f_verdict_for_spec : assert (verdict_for_spec_ok);
      f_verdict_after_layer : assert (verdict_after_layer_ok);
      f_egress_order : assert (egress_order_ok);
      f_shadow_room : assert (shadow_room_ok);
      f_egress_hold : assert (egress_hold_ok);
      f_rejected_fields : assert (rejected_fields_ok);
      f_good_iterations : assert (good_iterations_ok);
      f_good_job_drained : assert (good_drained_ok);
      f_busy : assert (busy_ok);
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_good_job_out :
  cover property (@(posedge clk) rst_n && egress_take && (ctrl_egress_job.err == ERR_NONE));
  c_second_iteration :
  cover property (@(posedge clk) rst_n && egress_take && (ctrl_egress_job.err == ERR_NONE)
                  && (ctrl_egress_job.iterations == ITER_W'(2)));
  c_stopped_job_out :
  cover property (@(posedge clk) rst_n && egress_take && (ctrl_egress_job.err == ERR_NONE)
                  && ctrl_egress_job.converged && (ctrl_egress_job.iterations
                                                   < shadow_head.max_iter));
  c_edges_full :
  cover property (@(posedge clk) rst_n && (32'(edges_inflight) == EDGES_INFLIGHT));
  c_layers_full :
  cover property (@(posedge clk) rst_n && (32'(layers_inflight) == LAYERS_INFLIGHT));
  c_verdict_first :
  cover property (@(posedge clk) rst_n && u_ctrl.u_issue.verdict_valid
                  && !u_ctrl.u_issue.spec_started);

endmodule

// =============================================================================
// dzg_polar_construct.sv : code construction, map buffers and job queue
// =============================================================================

module dzg_polar_construct
  import dzg_polar_pkg::*;
  import dzg_polar_table::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ingress_construct_desc_valid,
    output logic                      construct_ingress_desc_ready,
    input  polar_desc_t               ingress_construct_desc,
    output logic                      construct_sched_job_valid,
    input  logic                      sched_construct_job_ready,
    output polar_desc_t               construct_sched_job,
    input  logic                      sched_construct_map_free_valid,
    input  logic        [  MAP_W-1:0] sched_construct_map_free_index,
    input  logic        [  MAP_W-1:0] sched_construct_map_index,
    input  logic        [ LEAF_W-1:0] sched_construct_leaf,
    output leaf_type_e                construct_sched_leaf_type,
    input  logic        [STAGE_W-1:0] sched_construct_node_stage,
    input  logic        [ LEAF_W-1:0] sched_construct_node_index,
    output logic                      construct_sched_node_rate0
);

  localparam int RowW = NMAX_LOG - $clog2(ROW_ENTRIES);
  localparam int QueueW = (JOBQ_DEPTH > 1) ? $clog2(JOBQ_DEPTH) : 1;
  localparam int QueueCountW = $clog2(JOBQ_DEPTH + 1);

  // ===========================================================================
  // Descriptor intake and map allocation
  // ===========================================================================

  // A header-error descriptor goes straight to the queue. Any other one is
  // taken only when the next map buffer is free, so its construction starts
  // at once and the queue has room for it when it ends.
  logic                          desc_header_err;
  logic                          desc_take;
  logic                          build_start;
  logic                          build_done;
  logic                          busy_q;
  logic                          map_available;
  logic        [      MAP_W-1:0] alloc_q;
  logic        [       MAPS-1:0] map_owned_q;
  polar_desc_t                   build_desc_q;
  polar_desc_t                   build_desc;
  logic        [QueueCountW-1:0] jobq_count_q;
  logic                          jobq_room;

  assign desc_header_err = ingress_construct_desc.err != ERR_NONE;
  assign jobq_room = jobq_count_q != QueueCountW'(JOBQ_DEPTH);

  always_comb begin
    map_available = 1'b0;
    for (int m = 0; m < MAPS; m++) begin
      if (alloc_q == MAP_W'(m)) map_available = !map_owned_q[m];
    end
  end

  assign construct_ingress_desc_ready = !busy_q && jobq_room && (desc_header_err || map_available);
  assign desc_take = ingress_construct_desc_valid && construct_ingress_desc_ready;
  assign build_start = desc_take && !desc_header_err;

  always_comb begin
    build_desc     = ingress_construct_desc;
    build_desc.map = alloc_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      alloc_q     <= '0;
      map_owned_q <= '0;
    end else begin
      if (build_start) busy_q <= 1'b1;
      else if (build_done) busy_q <= 1'b0;

      if (build_start) alloc_q <= (alloc_q == MAP_W'(MAPS - 1)) ? '0 : alloc_q + 1'b1;

      for (int m = 0; m < MAPS; m++) begin
        if (build_start && (alloc_q == MAP_W'(m))) begin
          map_owned_q[m] <= 1'b1;
        end else if (sched_construct_map_free_valid
                     && (sched_construct_map_free_index == MAP_W'(m))) begin
          map_owned_q[m] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_start) build_desc_q <= build_desc;
  end

  // ===========================================================================
  // Construction
  // ===========================================================================

  logic                                              build_map_wr_valid;
  logic       [       RowW-1:0]                      build_map_wr_row;
  leaf_type_e [ROW_ENTRIES-1:0]                      build_map_wr_types;
  logic       [   NMAX_LOG-1:1]                      build_map_wr_rate0_valid;
  logic       [   NMAX_LOG-1:1][(ROW_ENTRIES/2)-1:0] build_map_wr_rate0_flags;

  dzg_polar_construct_build u_build (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .construct_build_start   (build_start),
      .construct_build_n_log   (ingress_construct_desc.n_log),
      .construct_build_e       (ingress_construct_desc.e),
      .construct_build_k       (ingress_construct_desc.k),
      .construct_build_pc      (ingress_construct_desc.pc),
      .construct_build_pc_wm   (ingress_construct_desc.pc_wm),
      .construct_build_mode    (ingress_construct_desc.mode),
      .build_construct_done    (build_done),
      .build_map_wr_valid      (build_map_wr_valid),
      .build_map_wr_row        (build_map_wr_row),
      .build_map_wr_types      (build_map_wr_types),
      .build_map_wr_rate0_valid(build_map_wr_rate0_valid),
      .build_map_wr_rate0_flags(build_map_wr_rate0_flags)
  );

  // ===========================================================================
  // Map buffers
  // ===========================================================================

  logic       [MAPS-1:0] map_wr_valid;
  leaf_type_e            map_leaf_type  [MAPS];
  logic       [MAPS-1:0] map_node_rate0;

  for (genvar m = 0; m < MAPS; m++) begin : g_map
    assign map_wr_valid[m] = build_map_wr_valid && (build_desc_q.map == MAP_W'(m));

    dzg_polar_construct_map u_map (
        .clk                     (clk),
        .build_map_wr_valid      (map_wr_valid[m]),
        .build_map_wr_row        (build_map_wr_row),
        .build_map_wr_types      (build_map_wr_types),
        .build_map_wr_rate0_valid(build_map_wr_rate0_valid & {(NMAX_LOG - 1) {map_wr_valid[m]}}),
        .build_map_wr_rate0_flags(build_map_wr_rate0_flags),
        .sched_map_leaf          (sched_construct_leaf),
        .map_sched_leaf_type     (map_leaf_type[m]),
        .sched_map_node_stage    (sched_construct_node_stage),
        .sched_map_node_index    (sched_construct_node_index[LEAF_W-2:0]),
        .map_sched_node_rate0    (map_node_rate0[m])
    );
  end

  // a node of stage 1 or more has an index below N_MAX / 2
  logic unused_node_index_msb;

  assign unused_node_index_msb = sched_construct_node_index[LEAF_W-1];

  always_comb begin
    construct_sched_leaf_type  = LEAF_FROZEN;
    construct_sched_node_rate0 = 1'b0;
    for (int m = 0; m < MAPS; m++) begin
      if (sched_construct_map_index == MAP_W'(m)) begin
        construct_sched_leaf_type  = map_leaf_type[m];
        construct_sched_node_rate0 = map_node_rate0[m];
      end
    end
  end

  // ===========================================================================
  // Job queue to sched
  // ===========================================================================

  polar_desc_t              jobq_q         [JOBQ_DEPTH];
  logic        [QueueW-1:0] jobq_wr_q;
  logic        [QueueW-1:0] jobq_rd_q;
  logic                     jobq_push;
  logic                     jobq_pop;
  polar_desc_t              jobq_push_desc;

  assign jobq_push = (desc_take && desc_header_err) || build_done;
  assign jobq_push_desc = build_done ? build_desc_q : ingress_construct_desc;
  assign jobq_pop = construct_sched_job_valid && sched_construct_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobq_wr_q    <= '0;
      jobq_rd_q    <= '0;
      jobq_count_q <= '0;
    end else begin
      if (jobq_push) begin
        jobq_wr_q <= (jobq_wr_q == QueueW'(JOBQ_DEPTH - 1)) ? '0 : jobq_wr_q + 1'b1;
      end
      if (jobq_pop) begin
        jobq_rd_q <= (jobq_rd_q == QueueW'(JOBQ_DEPTH - 1)) ? '0 : jobq_rd_q + 1'b1;
      end
      if (jobq_push && !jobq_pop) jobq_count_q <= jobq_count_q + 1'b1;
      else if (jobq_pop && !jobq_push) jobq_count_q <= jobq_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < JOBQ_DEPTH; entry++) begin
      if (jobq_push && (jobq_wr_q == QueueW'(entry))) jobq_q[entry] <= jobq_push_desc;
    end
  end

  assign construct_sched_job_valid = jobq_count_q != '0;
  assign construct_sched_job       = jobq_q[jobq_rd_q];

endmodule

// =============================================================================
// dzg_polar_construct_checker.sv : job order, map ownership and build time
// =============================================================================

/* verilator lint_off SYNCASYNCNET */
module dzg_polar_construct_checker
  import dzg_polar_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ingress_construct_desc_valid,
    input logic                                   construct_ingress_desc_ready,
    input polar_desc_t                            ingress_construct_desc,
    input logic                                   construct_sched_job_valid,
    input logic                                   sched_construct_job_ready,
    input polar_desc_t                            construct_sched_job,
    input logic                                   sched_construct_map_free_valid,
    input logic        [               MAP_W-1:0] sched_construct_map_free_index,
    input logic        [               MAP_W-1:0] sched_construct_map_index,
    input logic        [              LEAF_W-1:0] sched_construct_leaf,
    input leaf_type_e                             construct_sched_leaf_type,
    input logic        [             STAGE_W-1:0] sched_construct_node_stage,
    input logic        [              LEAF_W-1:0] sched_construct_node_index,
    input logic                                   construct_sched_node_rate0,
    // bound internals
    input logic        [                MAPS-1:0] map_wr_valid,
    input logic                                   jobq_push,
    input logic        [$clog2(JOBQ_DEPTH+1)-1:0] jobq_count_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ShadowDepth = 8;
  localparam int ShadowW = $clog2(ShadowDepth);
  localparam int BuildSlack = 16;

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && reset_seen;

  typedef enum logic [1:0] {
    MAP_FREE  = 2'd0,
    MAP_BUILD = 2'd1,
    MAP_SCHED = 2'd2
  } map_state_e;

  // read by the testbench at the end of a run: jobs built, and per n_log the
  // most cycles from the take of a descriptor to its job being visible
  int unsigned jobs_built;
  int          build_cycles_max[NMAX_LOG+1];

  // ===========================================================================
  // Events
  // ===========================================================================

  logic        desc_take;
  logic        desc_good;
  logic        job_take;

  assign desc_take = ingress_construct_desc_valid && construct_ingress_desc_ready;
  assign desc_good = ingress_construct_desc.err == ERR_NONE;
  assign job_take  = construct_sched_job_valid && sched_construct_job_ready;

  // ===========================================================================
  // Shadow job order and map owners
  // ===========================================================================

  polar_desc_t               shadow_q          [ShadowDepth];
  logic        [ShadowW-1:0] shadow_wr_q;
  logic        [ShadowW-1:0] shadow_rd_q;
  logic        [  ShadowW:0] shadow_count_q;
  map_state_e                map_state_q       [       MAPS];
  logic        [  MAP_W-1:0] alloc_q;
  logic                      building_q;
  logic        [  MAP_W-1:0] building_map_q;
  logic        [ NLOG_W-1:0] building_n_log_q;
  int                        building_cycles_q;
  polar_desc_t               expected_in;
  logic                      alloc_free;

  always_comb begin
    expected_in = ingress_construct_desc;
    if (desc_good) expected_in.map = alloc_q;
    alloc_free = 1'b0;
    for (int m = 0; m < MAPS; m++) begin
      if (alloc_q == MAP_W'(m)) alloc_free = map_state_q[m] == MAP_FREE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q       <= '0;
      shadow_rd_q       <= '0;
      shadow_count_q    <= '0;
      alloc_q           <= '0;
      building_q        <= 1'b0;
      building_map_q    <= '0;
      building_n_log_q  <= '0;
      building_cycles_q <= 0;
      jobs_built        <= 0;
      for (int m = 0; m < MAPS; m++) map_state_q[m] <= MAP_FREE;
      for (int n = 0; n <= NMAX_LOG; n++) build_cycles_max[n] <= -1;
    end else begin
      if (desc_take) begin
        shadow_q[shadow_wr_q] <= expected_in;
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (job_take) shadow_rd_q <= shadow_rd_q + 1'b1;
      shadow_count_q <= shadow_count_q + (ShadowW + 1)'(desc_take) - (ShadowW + 1)'(job_take);

      if (building_q) building_cycles_q <= building_cycles_q + 1;

      if (desc_take && desc_good) begin
        alloc_q           <= (alloc_q == MAP_W'(MAPS - 1)) ? '0 : alloc_q + 1'b1;
        building_q        <= 1'b1;
        building_map_q    <= alloc_q;
        building_n_log_q  <= ingress_construct_desc.n_log;
        building_cycles_q <= 1;
        for (int m = 0; m < MAPS; m++) begin
          if (alloc_q == MAP_W'(m)) map_state_q[m] <= MAP_BUILD;
        end
      end else if (building_q && jobq_push) begin
        building_q <= 1'b0;
        jobs_built <= jobs_built + 1;
        for (int m = 0; m < MAPS; m++) begin
          if (building_map_q == MAP_W'(m)) map_state_q[m] <= MAP_SCHED;
        end
        if (building_cycles_q + 1 > build_cycles_max[building_n_log_q]) begin
          build_cycles_max[building_n_log_q] <= building_cycles_q + 1;
        end
      end

      if (sched_construct_map_free_valid) begin
        for (int m = 0; m < MAPS; m++) begin
          if (sched_construct_map_free_index == MAP_W'(m)) map_state_q[m] <= MAP_FREE;
        end
      end
    end
  end

  // ===========================================================================
  // Descriptor order
  // ===========================================================================

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid && !construct_ingress_desc_ready |=>
      ingress_construct_desc_valid && $stable(
      ingress_construct_desc
  ))
  else $error("construct: ingress withdrew or changed a descriptor before it was taken");

  a_desc_size :
  assert property (@(posedge clk) disable iff (!checks_live)
      desc_take && desc_good |-> (int'(ingress_construct_desc.n_log) >= N_MIN_LOG)
      && (int'(ingress_construct_desc.n_log) <= NMAX_LOG))
  else $error("construct: n_log %0d outside the build", $sampled(ingress_construct_desc.n_log));

  a_shadow_room :
  assert property (@(posedge clk) disable iff (!checks_live)
      desc_take |-> shadow_count_q < (ShadowW + 1)'(ShadowDepth))
  else $error("construct: more than %0d descriptors inside", ShadowDepth);

  a_job_order :
  assert property (@(posedge clk) disable iff (!checks_live)
      job_take |-> (shadow_count_q != '0) && (construct_sched_job == shadow_q[shadow_rd_q]))
  else
    $error(
        "construct: job tag %04h map %0d out of order or changed",
        $sampled(
            construct_sched_job.tag
        ),
        $sampled(
            construct_sched_job.map
        )
    );

  a_job_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
      construct_sched_job_valid && !sched_construct_job_ready |=>
      construct_sched_job_valid && $stable(
      construct_sched_job
  ))
  else $error("construct: job withdrawn or changed before it was taken");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!checks_live) jobq_count_q <= ($clog2(
      JOBQ_DEPTH + 1
  ))'(JOBQ_DEPTH))
  else $error("construct: job queue holds %0d", $sampled(jobq_count_q));

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!checks_live)
      construct_sched_job_valid == (jobq_count_q != '0))
  else $error("construct: job valid does not match the queue count");

  // ===========================================================================
  // Map ownership
  // ===========================================================================

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!checks_live) desc_take && desc_good |-> alloc_free)
  else $error("construct: map %0d allocated before it was freed", $sampled(alloc_q));

  a_one_build :
  assert property (@(posedge clk) disable iff (!checks_live) desc_take && desc_good |-> !building_q)
  else $error("construct: a second construction started");

  for (genvar m = 0; m < MAPS; m++) begin : g_map
    a_write_owner :
    assert property (@(posedge clk) disable iff (!checks_live)
        map_wr_valid[m] |-> building_q && (building_map_q == MAP_W'(m))
        && (map_state_q[m] == MAP_BUILD))
    else $error("construct: map %0d written outside its construction", m);

    a_free_owned :
    assert property (@(posedge clk) disable iff (!checks_live)
        sched_construct_map_free_valid && (sched_construct_map_free_index == MAP_W'(m)) |->
        (map_state_q[m] == MAP_SCHED))
    else $error("construct: map %0d freed while not handed to sched", m);
  end

  a_free_index :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_construct_map_free_valid |-> int'(sched_construct_map_free_index) < MAPS)
  else $error("construct: free of map %0d", $sampled(sched_construct_map_free_index));

  // ===========================================================================
  // Construction time
  // ===========================================================================

  // building_cycles_q counts from 1 in the cycle after the descriptor was
  // taken. The job is visible to sched in the cycle after its push, so the
  // count at the push must stay below the bound.
  a_build_time :
  assert property (@(posedge clk) disable iff (!checks_live)
      building_q |-> building_cycles_q < ((1 << building_n_log_q) / 4 + BuildSlack))
  else
    $error(
        "construct: map of N = %0d not built within N/4 + %0d cycles",
        1 << $sampled(
            building_n_log_q
        ),
        BuildSlack
    );

  a_push_source :
  assert property (@(posedge clk) disable iff (!checks_live)
      jobq_push |-> building_q || (desc_take && !desc_good))
  else $error("construct: job pushed with no construction ending");

  // ===========================================================================
  // Intake without needless stalls
  // ===========================================================================

  // Every descriptor inside is either in construction or in the job queue,
  // so the queue fill follows from the shadow alone.
  logic [ShadowW:0] queue_fill;
  logic             queue_open;

  assign queue_fill = shadow_count_q - (ShadowW + 1)'(building_q);
  assign queue_open = queue_fill < (ShadowW + 1)'(JOBQ_DEPTH);

  a_take_good :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid && desc_good && alloc_free && !building_q && queue_open |->
      construct_ingress_desc_ready)
  else
    $error(
        "construct: descriptor held while map %0d, the builder and the queue were free",
        $sampled(
            alloc_q
        )
    );

  a_take_header_error :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid && !desc_good && !building_q && queue_open |->
      construct_ingress_desc_ready)
  else $error("construct: header-error descriptor held while the builder and the queue were free");

  c_wait_for_map :
  cover property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid && desc_good && !building_q && !alloc_free);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!checks_live) jobq_count_q == ($clog2(
      JOBQ_DEPTH + 1
  ))'(JOBQ_DEPTH));

  c_free_and_build :
  cover property (@(posedge clk) disable iff (!checks_live)
      sched_construct_map_free_valid && (|map_wr_valid));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind dzg_polar_construct dzg_polar_construct_checker u_construct_checker (
    .*,
    .map_wr_valid(map_wr_valid),
    .jobq_push   (jobq_push),
    .jobq_count_q(jobq_count_q)
);

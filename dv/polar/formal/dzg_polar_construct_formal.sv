// =============================================================================
// dzg_polar_construct_formal.sv : map buffer ownership and job order proofs
// =============================================================================

module dzg_polar_construct_formal
  import dzg_polar_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    // descriptor queue of ingress, tag set by the harness
    input logic        free_desc_valid,
    input polar_desc_t free_desc,
    // sched
    input logic        free_job_ready,
    input logic        free_release
);

  localparam int SeqW     = 4;
  localparam int SeqDepth = 1 << SeqW;

  typedef enum logic [1:0] {
    MAP_FREE   = 2'd0,
    MAP_BUILD  = 2'd1,
    MAP_QUEUED = 2'd2,
    MAP_SCHED  = 2'd3
  } map_state_e;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  polar_desc_t        desc;
  logic               desc_ready;
  logic               job_valid;
  polar_desc_t        job;
  logic               map_free_valid;
  logic [  MAP_W-1:0] map_free_index;
  /* verilator lint_off UNUSEDSIGNAL */
  leaf_type_e         leaf_type;
  logic               node_rate0;
  /* verilator lint_on UNUSEDSIGNAL */

  dzg_polar_construct u_construct (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_construct_desc_valid  (free_desc_valid),
      .construct_ingress_desc_ready  (desc_ready),
      .ingress_construct_desc        (desc),
      .construct_sched_job_valid     (job_valid),
      .sched_construct_job_ready     (free_job_ready),
      .construct_sched_job           (job),
      .sched_construct_map_free_valid(map_free_valid),
      .sched_construct_map_free_index(map_free_index),
      .sched_construct_map_index     ('0),
      .sched_construct_leaf          ('0),
      .construct_sched_leaf_type     (leaf_type),
      .sched_construct_node_stage    ('0),
      .sched_construct_node_index    ('0),
      .construct_sched_node_rate0    (node_rate0)
  );

  // ===========================================================================
  // Abstract ingress
  // ===========================================================================

  // Every descriptor's tag is its sequence number. A descriptor that waits
  // stays as it is.
  logic              desc_take;
  logic              desc_good;
  logic [SeqW-1:0]   in_seq_q;
  logic              held_valid_q;
  polar_desc_t       held_desc_q;
  logic              desc_ok;

  assign desc_take = free_desc_valid && desc_ready;
  assign desc_good = desc_take && (desc.err == ERR_NONE);

  always_comb begin
    desc     = free_desc;
    desc.tag = TAG_W'(in_seq_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq_q     <= '0;
      held_valid_q <= 1'b0;
      held_desc_q  <= '0;
    end else begin
      if (desc_take) in_seq_q <= in_seq_q + 1'b1;
      held_valid_q <= free_desc_valid && !desc_ready;
      held_desc_q  <= free_desc;
    end
  end

  always_comb begin
    desc_ok = !free_desc_valid || (free_desc.err inside {ERR_A, ERR_E, ERR_LIST, ERR_RESERVED});
    if (free_desc_valid && (free_desc.err == ERR_NONE)) begin
      desc_ok = (32'(free_desc.n_log) == NMAX_LOG) && (free_desc.a != '0)
                && (K_W'(free_desc.a) <= free_desc.k)
                && (32'(free_desc.k) + (free_desc.pc ? N_PC : 0) <= N_MAX)
                && ((1 << free_desc.list_log) <= L_MAX)
                && (free_desc.mode inside {RM_REPEAT, RM_PUNCT, RM_SHORTEN});
    end
    if (held_valid_q) desc_ok = desc_ok && free_desc_valid && (free_desc == held_desc_q);
  end

  // ===========================================================================
  // Abstract sched
  // ===========================================================================

  // sched takes jobs at will and frees the maps it was given, oldest first,
  // at any later cycle
  logic             job_pop;
  logic             job_pop_good;
  logic [MAP_W-1:0] sched_oldest_q;
  logic [      1:0] sched_count_q;

  assign job_pop        = job_valid && free_job_ready;
  assign job_pop_good   = job_pop && (job.err == ERR_NONE);
  assign map_free_valid = free_release && (sched_count_q != '0);
  assign map_free_index = sched_oldest_q;

  function automatic logic [MAP_W-1:0] map_after(input logic [MAP_W-1:0] map);
    return (map == MAP_W'(MAPS - 1)) ? '0 : map + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_oldest_q <= '0;
      sched_count_q  <= '0;
    end else begin
      if (map_free_valid) sched_oldest_q <= map_after(sched_oldest_q);
      sched_count_q <= sched_count_q + 2'(job_pop_good) - 2'(map_free_valid);
    end
  end

  // ===========================================================================
  // Map owners and job order
  // ===========================================================================

  logic                           build_start;
  logic                           build_done;
  logic       [     MAP_W-1:0]    build_map;
  map_state_e [      MAPS-1:0]    map_state_q;
  logic       [     MAP_W-1:0]    alloc_turn_q;
  logic       [     MAP_W-1:0]    pop_turn_q;
  logic       [      SeqW-1:0]    out_seq_q;
  logic       [  SeqDepth-1:0]    exp_good_q;

  assign build_start = u_construct.build_start;
  assign build_done  = u_construct.build_done;
  assign build_map   = u_construct.build_desc_q.map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_state_q  <= {MAPS{MAP_FREE}};
      alloc_turn_q <= '0;
      pop_turn_q   <= '0;
      out_seq_q    <= '0;
      exp_good_q   <= '0;
    end else begin
      for (int m = 0; m < MAPS; m++) begin
        if (build_start && (u_construct.alloc_q == MAP_W'(m))) map_state_q[m] <= MAP_BUILD;
        else if (build_done && (build_map == MAP_W'(m))) map_state_q[m] <= MAP_QUEUED;
        else if (job_pop_good && (job.map == MAP_W'(m))) map_state_q[m] <= MAP_SCHED;
        else if (map_free_valid && (map_free_index == MAP_W'(m))) map_state_q[m] <= MAP_FREE;
      end
      if (build_start) alloc_turn_q <= map_after(alloc_turn_q);
      if (job_pop_good) pop_turn_q <= map_after(pop_turn_q);
      if (job_pop) out_seq_q <= out_seq_q + 1'b1;
      if (desc_take) exp_good_q[in_seq_q] <= desc.err == ERR_NONE;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic write_owner_ok;
  logic write_sched_ok;
  logic reuse_ok;
  logic alloc_order_ok;
  logic job_order_ok;
  logic job_map_ok;

  always_comb begin
    write_owner_ok = 1'b1;
    write_sched_ok = 1'b1;
    for (int m = 0; m < MAPS; m++) begin
      if (u_construct.map_wr_valid[m]) begin
        write_owner_ok = write_owner_ok && (map_state_q[m] == MAP_BUILD);
        write_sched_ok = write_sched_ok && (map_state_q[m] != MAP_SCHED);
      end
    end
    reuse_ok       = map_state_q[u_construct.alloc_q] == MAP_FREE;
    alloc_order_ok = (u_construct.alloc_q == alloc_turn_q) && (32'(alloc_turn_q) < MAPS);
    job_order_ok   = (job.tag == TAG_W'(out_seq_q)) && ((job.err == ERR_NONE) == exp_good_q[out_seq_q]);
    job_map_ok     = (job.err != ERR_NONE) || ((job.map == pop_turn_q) && (map_state_q[job.map] == MAP_QUEUED));
  end

  // ===========================================================================
  // Helpers for the induction
  // ===========================================================================

  // Construction takes 12 cycles from the start to the done pulse: select
  // rows 3 to 0, a gap, mark rows 0 to 3, and three pipeline stages.
  localparam int Rows       = N_MAX / 8;
  localparam int BuildLast  = 2 * Rows + 4;

  logic [3:0] build_cycle_q;
  logic       builder_ok;
  logic       queue_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) build_cycle_q <= '0;
    else if (build_start) build_cycle_q <= 4'd1;
    else if (build_done) build_cycle_q <= '0;
    else if (build_cycle_q != '0) build_cycle_q <= build_cycle_q + 1'b1;
  end

  function automatic logic issue_at(input int t, output logic mark, output int row);
    mark = 1'b0;
    row  = 0;
    if ((t >= 1) && (t <= Rows)) begin
      row = Rows - t;
      return 1'b1;
    end
    if ((t >= Rows + 2) && (t <= 2 * Rows + 1)) begin
      mark = 1'b1;
      row  = t - Rows - 2;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    int   t;
    int   row;
    logic mark;
    logic valid;
    t = 32'(build_cycle_q);
    builder_ok = (u_construct.busy_q == (build_cycle_q != '0)) && (t <= BuildLast);
    if (build_cycle_q != '0) begin
      builder_ok = builder_ok && (32'(u_construct.u_build.job_q.n_log) == NMAX_LOG)
                   && (map_state_q[build_map] == MAP_BUILD)
                   && (alloc_turn_q == map_after(build_map));
    end
    valid = issue_at(t, mark, row);
    builder_ok = builder_ok && (u_construct.u_build.issue_valid_q == valid)
                 && (u_construct.u_build.issue_gap_q == (t == Rows + 1))
                 && (!valid || ((u_construct.u_build.issue_pass_q == mark)
                                && (32'(u_construct.u_build.issue_row_q) == row)))
                 && ((t != Rows + 1) || ((u_construct.u_build.issue_pass_q == 1'b1)
                                         && (u_construct.u_build.issue_row_q == '0)));
    valid = issue_at(t - 1, mark, row);
    builder_ok = builder_ok && (u_construct.u_build.e1_valid_q == valid)
                 && (!valid || ((u_construct.u_build.e1_pass_q == mark)
                                && (32'(u_construct.u_build.e1_row_q) == row)));
    valid = issue_at(t - 2, mark, row);
    builder_ok = builder_ok && (u_construct.u_build.e2_valid_q == valid)
                 && (!valid || ((u_construct.u_build.e2_pass_q == mark)
                                && (32'(u_construct.u_build.e2_row_q) == row)));
    valid = issue_at(t - 3, mark, row) && mark;
    builder_ok = builder_ok && (u_construct.u_build.e3_valid_q == valid)
                 && (!valid || (32'(u_construct.u_build.e3_row_q) == row));
  end

  // Queue entries in sequence, the good ones holding the queued maps in turn
  always_comb begin
    logic [SeqW-1:0]  seq;
    logic [MAP_W-1:0] map;
    polar_desc_t      entry;
    int               queued;
    int               held;
    seq    = out_seq_q;
    map    = pop_turn_q;
    queued = 0;
    held   = 0;
    queue_ok = (32'(u_construct.jobq_count_q) <= JOBQ_DEPTH)
               && (2'(u_construct.jobq_wr_q - u_construct.jobq_rd_q) == 2'(u_construct.jobq_count_q))
               && (32'(pop_turn_q) < MAPS) && (32'(sched_oldest_q) < MAPS)
               && (u_construct.alloc_q == alloc_turn_q);
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      entry = u_construct.jobq_q[2'(u_construct.jobq_rd_q + 2'(i))];
      if (i < 32'(u_construct.jobq_count_q)) begin
        queue_ok = queue_ok && (entry.tag == TAG_W'(seq))
                   && ((entry.err == ERR_NONE) == exp_good_q[seq])
                   && (entry.err inside {ERR_NONE, ERR_A, ERR_E, ERR_LIST, ERR_RESERVED});
        if (entry.err == ERR_NONE) begin
          queue_ok = queue_ok && (entry.map == map) && (map_state_q[map] == MAP_QUEUED);
          map = map_after(map);
          queued++;
        end
        seq = seq + 1'b1;
      end
    end
    // the queue keeps room for the job in construction
    if (build_cycle_q != '0) begin
      queue_ok = queue_ok && (32'(u_construct.jobq_count_q) < JOBQ_DEPTH) && (build_map == map)
                 && (u_construct.build_desc_q.tag == TAG_W'(seq))
                 && (u_construct.build_desc_q.err == ERR_NONE) && exp_good_q[seq];
      map = map_after(map);
      seq = seq + 1'b1;
    end
    queue_ok = queue_ok && (seq == in_seq_q) && (map == alloc_turn_q);

    // maps held by sched, oldest first, end at the pop turn
    map = sched_oldest_q;
    for (int i = 0; i < MAPS; i++) begin
      if (i < 32'(sched_count_q)) begin
        queue_ok = queue_ok && (map_state_q[map] == MAP_SCHED);
        map = map_after(map);
        held++;
      end
    end
    queue_ok = queue_ok && (map == pop_turn_q) && (32'(sched_count_q) + queued
               + 32'(build_cycle_q != '0) <= MAPS);
    for (int m = 0; m < MAPS; m++) begin
      queue_ok = queue_ok && (u_construct.map_owned_q[m] == (map_state_q[m] != MAP_FREE));
    end
    queue_ok = queue_ok && (held + queued + 32'(build_cycle_q != '0)
                            == 32'(u_construct.map_owned_q[0]) + 32'(u_construct.map_owned_q[1])
                               + 32'(u_construct.map_owned_q[2]));
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_desc : assume (desc_ok);
  end

  always_comb begin
    if (rst_n) begin
      f_write_owner : assert (write_owner_ok);
      f_write_sched : assert (write_sched_ok);
      f_reuse : assert (!build_start || reuse_ok);
      f_alloc_order : assert (!build_start || alloc_order_ok);
      f_job_order : assert (!job_valid || job_order_ok);
      f_job_map : assert (!job_valid || job_map_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_inv_builder : assert (builder_ok);
      f_inv_queue : assert (queue_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int builds = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) if (rst_n && build_done) builds <= builds + 1;

  m_desc :
  assume property (@(posedge clk) disable iff (!rst_n) desc_ok)
  else sva_fail("m_desc");

  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) write_owner_ok)
  else sva_fail("a_write_owner");
  a_write_sched :
  assert property (@(posedge clk) disable iff (!rst_n) write_sched_ok)
  else sva_fail("a_write_sched");
  a_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> reuse_ok)
  else sva_fail("a_reuse");
  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> alloc_order_ok)
  else sva_fail("a_alloc_order");
  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_order_ok)
  else sva_fail("a_job_order");
  a_job_map :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_map_ok)
  else sva_fail("a_job_map");
  a_inv_builder :
  assert property (@(posedge clk) disable iff (!rst_n) builder_ok)
  else sva_fail("a_inv_builder");
  a_inv_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok)
  else sva_fail("a_inv_queue");

`endif

endmodule

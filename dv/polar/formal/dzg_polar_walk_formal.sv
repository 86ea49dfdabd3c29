// =============================================================================
// dzg_polar_walk_formal.sv : sched walk, timing and buffer proofs
// =============================================================================

module dzg_polar_walk_formal
  import dzg_polar_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // head of the construct queue
    input logic                       free_job_valid,
    input polar_desc_t                free_job,
    // map of the job that starts, one leaf type per leaf
    input leaf_type_e  [N_MAX-1:0]    free_map,
    // ingress load reports
    input logic                       free_load_valid,
    input logic        [ERR_W-1:0]    free_load_err,
    // egress
    input logic                       free_token_ready,
    input logic                       free_tbuf_free
);

  localparam int LeafCountW = LEAF_W + 1;
  localparam int CostW      = 12;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                 job_ready;
  logic                 map_free_valid;
  logic [  MAP_W-1:0]   map_free_index;
  logic [  MAP_W-1:0]   map_index;
  logic [ LEAF_W-1:0]   map_leaf;
  leaf_type_e           map_leaf_type;
  logic [STAGE_W-1:0]   node_stage;
  logic [ LEAF_W-1:0]   node_index;
  logic                 node_rate0;
  logic                 bank_free_valid;
  logic                 bank_free_bank;
  logic                 token_valid;
  polar_token_t         token;
  logic                 tbuf_free_valid;
  logic [ TBUF_W-1:0]   tbuf_free_index;
  logic                 op_valid;
  polar_op_t            op;
  polar_ctx_t           ctx;
  logic                 job_start;
  logic                 job_end;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 rd_bank;
  logic [  ROW_W-1:0]   rd_row;
  logic                 busy;
  /* verilator lint_on UNUSEDSIGNAL */

  dzg_polar_sched u_sched (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .construct_sched_job_valid     (free_job_valid),
      .sched_construct_job_ready     (job_ready),
      .construct_sched_job           (free_job),
      .sched_construct_map_free_valid(map_free_valid),
      .sched_construct_map_free_index(map_free_index),
      .sched_construct_map_index     (map_index),
      .sched_construct_leaf          (map_leaf),
      .construct_sched_leaf_type     (map_leaf_type),
      .sched_construct_node_stage    (node_stage),
      .sched_construct_node_index    (node_index),
      .construct_sched_node_rate0    (node_rate0),
      .ingress_sched_load_valid      (free_load_valid),
      .ingress_sched_load_bank       (1'b0),
      .ingress_sched_load_err        (free_load_err),
      .sched_ingress_bank_free_valid (bank_free_valid),
      .sched_ingress_bank_free_bank  (bank_free_bank),
      .sched_egress_token_valid      (token_valid),
      .egress_sched_token_ready      (free_token_ready),
      .sched_egress_token            (token),
      .egress_sched_tbuf_free_valid  (tbuf_free_valid),
      .egress_sched_tbuf_free_index  (tbuf_free_index),
      .sched_core_op_valid           (op_valid),
      .sched_core_op                 (op),
      .sched_core_ctx                (ctx),
      .sched_list_job_start          (job_start),
      .sched_list_job_end            (job_end),
      .sched_chmem_rd_bank           (rd_bank),
      .sched_chmem_rd_row            (rd_row),
      .sched_regs_busy               (busy)
  );

  logic head_take;
  logic head_good;
  logic start_now;

  assign head_take = free_job_valid && job_ready;
  assign head_good = head_take && (free_job.err == ERR_NONE);
  assign start_now = u_sched.job_start;

  // ===========================================================================
  // Abstract map
  // ===========================================================================

  // The map is free at the start of each job and fixed until its end. A node
  // is rate-0 when every leaf under it is frozen.
  leaf_type_e [N_MAX-1:0] map_q;
  logic       [N_MAX-1:0] frozen;

  always_ff @(posedge clk) begin
    if (start_now) map_q <= free_map;
  end

  always_comb begin
    for (int i = 0; i < N_MAX; i++) frozen[i] = map_q[i] == LEAF_FROZEN;
  end

  function automatic logic node_frozen(input logic [STAGE_W-1:0] stage,
                                       input logic [LEAF_W-1:0] node);
    logic all;
    all = 1'b1;
    for (int i = 0; i < N_MAX; i++) begin
      if ((LEAF_W'(i) >> stage) == node) all = all && frozen[i];
    end
    return all;
  endfunction

  assign map_leaf_type = map_q[map_leaf];
  assign node_rate0    = node_frozen(node_stage, node_index);

  function automatic logic map_legal(input leaf_type_e [N_MAX-1:0] map,
                                     input logic [K_W-1:0] k, input logic pc);
    int info;
    int parity;
    info   = 0;
    parity = 0;
    for (int i = 0; i < N_MAX; i++) begin
      if (map[i] == LEAF_INFO) info++;
      if (map[i] == LEAF_PC) parity++;
      if (map[i] == 2'd3) return 1'b0;
    end
    return (info == int'(k)) && (parity == (pc ? N_PC : 0));
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Good jobs take banks and maps round robin. At most two banks are loaded
  // and not freed, and the reports come in job order.
  polar_desc_t            held_job_q;
  logic                   held_valid_q;
  logic                   bank_next_q;
  logic       [MAP_W-1:0] map_next_q;
  logic       [      3:0] banks_held_q;
  logic       [      3:0] loads_ahead_q;
  logic                   job_ok;
  logic                   load_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q  <= 1'b0;
      held_job_q    <= '0;
      bank_next_q   <= 1'b0;
      map_next_q    <= '0;
      banks_held_q  <= '0;
      loads_ahead_q <= '0;
    end else begin
      held_valid_q <= free_job_valid && !job_ready;
      held_job_q   <= free_job;
      if (head_good) begin
        bank_next_q <= !bank_next_q;
        map_next_q  <= (map_next_q == MAP_W'(MAPS - 1)) ? '0 : map_next_q + 1'b1;
      end
      banks_held_q  <= banks_held_q + 4'(free_load_valid) - 4'(bank_free_valid);
      loads_ahead_q <= loads_ahead_q + 4'(free_load_valid) - 4'(head_good);
    end
  end

  always_comb begin
    job_ok = !free_job_valid || (free_job.err inside {ERR_A, ERR_E, ERR_LIST, ERR_RESERVED});
    if (free_job_valid && (free_job.err == ERR_NONE)) begin
      job_ok = (32'(free_job.n_log) == NMAX_LOG) && (free_job.k != '0)
               && (32'(free_job.k) + (free_job.pc ? N_PC : 0) <= N_MAX)
               && ((1 << free_job.list_log) <= L_MAX)
               && (free_job.bank == bank_next_q) && (free_job.map == map_next_q);
    end
    if (held_valid_q) job_ok = job_ok && free_job_valid && (free_job == held_job_q);
    // A job cut short at its header reports its load without waiting for
    // its bank. Every reported job holds a descriptor entry or a map until
    // sched takes it.
    load_ok = !free_load_valid || (((banks_held_q < 4'd2) || (free_load_err == ERR_SHORT))
                                   && (loads_ahead_q < 4'(DESC_DEPTH + MAPS))
                                   && (free_load_err inside {ERR_NONE, ERR_SHORT, ERR_LONG}));
  end

  // Egress frees traceback buffers in the order sched took them, each after
  // its job's decode has ended.
  logic [ TBUF_W-1:0] tbuf_oldest_q;
  logic [        1:0] tbuf_ended_q;

  assign tbuf_free_valid = free_tbuf_free && (tbuf_ended_q != '0);
  assign tbuf_free_index = tbuf_oldest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_oldest_q <= '0;
      tbuf_ended_q  <= '0;
    end else begin
      if (tbuf_free_valid) begin
        tbuf_oldest_q <= (tbuf_oldest_q == TBUF_W'(TBUFS - 1)) ? '0 : tbuf_oldest_q + 1'b1;
      end
      tbuf_ended_q <= tbuf_ended_q + 2'(job_end) - 2'(tbuf_free_valid);
    end
  end

  // ===========================================================================
  // Shadow of the walk
  // ===========================================================================

  logic                  in_job_q;
  logic                  job_pc_q;
  logic [     K_W-1:0]   job_k_q;
  logic [LeafCountW-1:0] next_leaf_q;
  logic [ STAGE_W-1:0]   next_stage_q;
  logic                  next_g_q;
  logic [         2:0]   end_count_q;
  logic [     K_W-1:0]   info_count_q;
  logic [         2:0]   pc_count_q;
  logic [   CostW-1:0]   cost_q;
  logic [   CostW-1:0]   cycles_q;
  logic [         1:0]   gap_q;
  logic                  start_pc_q;

  logic                  op_first;
  logic                  op_done;
  logic                  op_jump;
  logic                  op_info;
  logic                  op_pc;
  logic [LeafCountW-1:0] job_size;
  logic [LeafCountW-1:0] leaf_after;
  logic [ STAGE_W-1:0]   stage_after;

  assign op_first = op_valid && (op.row == '0);
  assign op_done  = op_valid && op.last;
  assign op_jump  = op_done && (op.kind != OP_STAGE);
  assign op_info  = op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_INFO);
  assign op_pc    = op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_PC);
  assign job_size   = LeafCountW'(1) << ctx.n_log;
  assign leaf_after = next_leaf_q + (LeafCountW'(1) << op.stage);

  always_comb begin
    stage_after = '0;
    for (int b = LeafCountW - 1; b >= 0; b--) begin
      if (leaf_after[b]) stage_after = STAGE_W'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pc_q <= 1'b0;
    end else if (start_now) begin
      start_pc_q <= free_job.pc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q     <= 1'b0;
      job_pc_q     <= 1'b0;
      job_k_q      <= '0;
      next_leaf_q  <= '0;
      next_stage_q <= '0;
      next_g_q     <= 1'b0;
      end_count_q  <= '0;
      info_count_q <= '0;
      pc_count_q   <= '0;
      cost_q       <= '0;
      cycles_q     <= '0;
      gap_q        <= '0;
    end else begin
      gap_q <= {gap_q[0], op_info};
      if (job_start) begin
        in_job_q     <= 1'b1;
        job_pc_q     <= start_pc_q;
        job_k_q      <= ctx.k;
        next_leaf_q  <= '0;
        next_stage_q <= STAGE_W'(ctx.n_log - 1'b1);
        next_g_q     <= 1'b0;
        end_count_q  <= '0;
        info_count_q <= '0;
        pc_count_q   <= '0;
        cost_q       <= '0;
        cycles_q     <= CostW'(1);
      end else begin
        if (job_end) in_job_q <= 1'b0;
        if (in_job_q) cycles_q <= cycles_q + 1'b1;
        if (op_valid) cost_q <= cost_q + (op_info ? CostW'(INFO_LEAF_CYCLES) : CostW'(1));
        if (op_info) info_count_q <= info_count_q + 1'b1;
        if (op_pc) pc_count_q <= pc_count_q + 1'b1;
        if (op_jump) begin
          next_leaf_q  <= leaf_after;
          next_stage_q <= stage_after;
          next_g_q     <= 1'b1;
        end else if (op_done) begin
          next_stage_q <= op.stage - 1'b1;
          next_g_q     <= 1'b0;
        end
        if (op_jump && (leaf_after == job_size)) begin
          end_count_q <= op_info ? 3'd5 : 3'd3;
        end else if (end_count_q != '0) begin
          end_count_q <= end_count_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Buffers in job order
  // ===========================================================================

  logic                   free_bank_next_q;
  logic [      MAP_W-1:0] free_map_next_q;
  logic [            2:0] jobs_held_q;
  logic [     TBUFS-1:0]  tbuf_busy_q;
  logic [     TBUF_W-1:0] tbuf_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_bank_next_q <= 1'b0;
      free_map_next_q  <= '0;
      jobs_held_q      <= '0;
      tbuf_busy_q      <= '0;
      tbuf_turn_q      <= '0;
    end else begin
      if (bank_free_valid) begin
        free_bank_next_q <= !free_bank_next_q;
        free_map_next_q  <= (free_map_next_q == MAP_W'(MAPS - 1)) ? '0 : free_map_next_q + 1'b1;
      end
      jobs_held_q <= jobs_held_q + 3'(head_good) - 3'(bank_free_valid);
      for (int t = 0; t < TBUFS; t++) begin
        if (start_now && (tbuf_turn_q == TBUF_W'(t))) tbuf_busy_q[t] <= 1'b1;
        else if (tbuf_free_valid && (tbuf_free_index == TBUF_W'(t))) tbuf_busy_q[t] <= 1'b0;
      end
      if (start_now) tbuf_turn_q <= (tbuf_turn_q == TBUF_W'(TBUFS - 1)) ? '0 : tbuf_turn_q + 1'b1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic op_in_job_ok;
  logic op_position_ok;
  logic op_rows_ok;
  logic op_node_ok;
  logic leaf_type_ok;
  logic gap_ok;
  logic end_leaves_ok;
  logic end_info_ok;
  logic end_pc_ok;
  logic end_time_ok;
  logic end_when_ok;
  logic free_pair_ok;
  logic free_order_ok;
  logic tbuf_alloc_ok;

  always_comb begin
    op_in_job_ok   = !op_valid || (in_job_q && !job_start && (end_count_q == '0));
    op_position_ok = !op_first || ((LeafCountW'(op.leaf) == next_leaf_q)
                                   && (op.stage == next_stage_q) && (op.g == next_g_q)
                                   && (op.root == (NLOG_W'(op.stage) == ctx.n_log - 1'b1)));
    op_rows_ok     = !op_valid || ((32'(op.stage) > P_LOG)
                                   ? (op.last == (32'(op.row) == (1 << (32'(op.stage) - P_LOG)) - 1))
                                   : (op.last && (op.row == '0)));
    // a rate-0 operation covers a frozen node, and the walk descends only
    // into a node with a leaf that is not frozen
    op_node_ok     = !op_valid || (op.kind == OP_LEAF)
                     || ((op.kind == OP_RATE0) == node_frozen(op.stage, LEAF_W'(op.leaf >> op.stage)));
    leaf_type_ok   = !op_valid || (op.kind != OP_LEAF) || (op.stage != '0)
                     || (op.ltype == map_q[op.leaf]);
    gap_ok         = !op_valid || (gap_q == '0);
    end_leaves_ok  = !job_end || (next_leaf_q == job_size);
    end_info_ok    = !job_end || (info_count_q == job_k_q);
    end_pc_ok      = !job_end || (pc_count_q == (job_pc_q ? 3'(N_PC) : 3'd0));
    end_time_ok    = !job_end || (cycles_q == cost_q + CostW'(JOB_END_CYCLES));
    end_when_ok    = job_end == (in_job_q && (end_count_q == 3'd1));
    free_pair_ok   = bank_free_valid == map_free_valid;
    free_order_ok  = !bank_free_valid || ((jobs_held_q != '0) && (bank_free_bank == free_bank_next_q)
                                          && (map_free_index == free_map_next_q));
    tbuf_alloc_ok  = !start_now || ((u_sched.tbuf_next_q == tbuf_turn_q) && !tbuf_busy_q[tbuf_turn_q]);
  end


  // ===========================================================================
  // Walk state, for the induction
  // ===========================================================================

  function automatic logic [STAGE_W-1:0] lowest_one(input logic [LeafCountW-1:0] value);
    logic [STAGE_W-1:0] stage;
    stage = STAGE_W'(LeafCountW - 1);
    for (int b = LeafCountW - 1; b >= 0; b--) begin
      if (value[b]) stage = STAGE_W'(b);
    end
    return stage;
  endfunction

  function automatic logic [ROW_W-1:0] rows_last(input logic [STAGE_W-1:0] stage);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int t = P_LOG + 1; t < NMAX_LOG; t++) begin
      if (stage == STAGE_W'(t)) row = ROW_W'((1 << (t - P_LOG)) - 1);
    end
    return row;
  endfunction

  function automatic logic [K_W-1:0] count_below(input leaf_type_e [N_MAX-1:0] map,
                                                 input leaf_type_e kind,
                                                 input logic [LeafCountW-1:0] limit);
    logic [K_W-1:0] count;
    count = '0;
    for (int i = 0; i < N_MAX; i++) begin
      if ((LeafCountW'(i) < limit) && (map[i] == kind)) count = count + 1'b1;
    end
    return count;
  endfunction

  logic [1:0]            walk_state;
  logic [LeafCountW-1:0] walk_leaf;
  logic [LeafCountW-1:0] op_after;
  logic                  walk_run;
  logic                  walk_ok;
  logic                  end_ok;
  logic                  time_ok;
  logic                  held_ok;

  always_comb begin
    walk_state = u_sched.walk_state_q;
    walk_leaf  = u_sched.walk_leaf_q;
    walk_run   = walk_state == 2'd1;
    op_after   = LeafCountW'(op.leaf) + (LeafCountW'(1) << op.stage);

    // position of the walk against the shadow
    walk_ok = (in_job_q == (((walk_state != 2'd0) && !job_start) || job_end))
              && (!job_end || (walk_state == 2'd0) || job_start)
              && (!job_start || (u_sched.walk_state_q == 2'd1))
              && (u_sched.walk_node_q == LEAF_W'(walk_leaf >> u_sched.walk_stage_q))
              && ((walk_leaf & ((LeafCountW'(1) << u_sched.walk_stage_q) - 1'b1)) == '0)
              && (walk_leaf <= job_size) && (u_sched.walk_done_q == (walk_leaf == job_size))
              && ((32'(u_sched.walk_stage_q) < NMAX_LOG) || u_sched.walk_done_q)
              && ((32'(ctx.n_log) == NMAX_LOG) || ((walk_state == 2'd0) && !in_job_q && (walk_leaf == '0)))
              && (u_sched.stall_q != 2'd3) && (!op_valid || walk_run)
              && (!job_start || (walk_run && !op_valid && (walk_leaf == '0) && !u_sched.walk_g_q
                                 && (u_sched.stall_q == '0)
                                 && (u_sched.walk_stage_q == STAGE_W'(ctx.n_log - 1'b1))));
    if (op_valid) begin
      walk_ok = walk_ok && (LeafCountW'(op.leaf) == next_leaf_q) && (op.stage == next_stage_q)
                && (op.g == next_g_q) && (u_sched.op_row_last_q == rows_last(op.stage))
                && (op.row <= u_sched.op_row_last_q) && (op.last == (op.row == u_sched.op_row_last_q))
                && ((op.kind == OP_LEAF) == (op.stage == '0)) && (op.kind != 2'd3)
                && (op.root == (NLOG_W'(op.stage) == ctx.n_log - 1'b1))
                && (32'(op.stage) < NMAX_LOG) && (op_after <= job_size)
                && ((LeafCountW'(op.leaf) & ((LeafCountW'(1) << op.stage) - 1'b1)) == '0)
                && (op_node_ok && leaf_type_ok)
                && ((u_sched.stall_q == 2'd2) == op_info) && (!op_info || op.last);
      if (op.kind == OP_STAGE) begin
        walk_ok = walk_ok && (walk_leaf == LeafCountW'(op.leaf)) && (u_sched.walk_stage_q == op.stage - 1'b1)
                  && !u_sched.walk_g_q;
      end else begin
        walk_ok = walk_ok && (walk_leaf == op_after) && u_sched.walk_g_q
                  && (u_sched.walk_done_q || (u_sched.walk_stage_q == lowest_one(op_after)));
      end
    end else begin
      walk_ok = walk_ok && (u_sched.stall_q != 2'd2)
                && (!walk_run || job_start || (gap_q != '0) || u_sched.walk_done_q)
                && (!walk_run || job_start
                    || ((next_leaf_q == walk_leaf) && (u_sched.walk_done_q
                        || ((next_stage_q == u_sched.walk_stage_q) && (next_g_q == u_sched.walk_g_q)))));
    end
    walk_ok = walk_ok && ((u_sched.stall_q == 2'd1) == gap_q[0]) && (!gap_q[1] || !op_valid)
              && (gap_q != 2'b11) && (!gap_q[1] || (u_sched.stall_q == '0))
              && (!gap_q[0] || (walk_run && in_job_q)) && (!gap_q[1] || (walk_run && in_job_q) || job_start);

    // counts and the map of the job
    end_ok = !in_job_q || job_start
             || ((info_count_q == count_below(map_q, LEAF_INFO, next_leaf_q))
                 && (pc_count_q == 3'(count_below(map_q, LEAF_PC, next_leaf_q)))
                 && map_legal(map_q, job_k_q, job_pc_q) && (job_k_q == ctx.k));
    end_ok = end_ok && (start_pc_q == job_pc_q || !in_job_q || job_start)
             && ((walk_state == 2'd0) || map_legal(map_q, ctx.k, start_pc_q));
    if (end_count_q == 3'd5) end_ok = end_ok && walk_run && u_sched.walk_done_q && !op_valid && gap_q[0];
    if (end_count_q == 3'd4) end_ok = end_ok && walk_run && u_sched.walk_done_q && !op_valid && gap_q[1];
    if (end_count_q == 3'd3) end_ok = end_ok && (walk_state == 2'd2);
    if (end_count_q == 3'd2) end_ok = end_ok && (walk_state == 2'd3);
    if (end_count_q == 3'd1) end_ok = end_ok && u_sched.job_end_q;
    end_ok = end_ok && (end_count_q <= 3'd5) && (u_sched.job_end_q == (in_job_q && (end_count_q == 3'd1)))
             && ((walk_state == 2'd2) == (in_job_q && (end_count_q == 3'd3)))
             && ((walk_state == 2'd3) == (in_job_q && (end_count_q == 3'd2)));
    if (in_job_q && (end_count_q == '0)) begin
      end_ok = end_ok && walk_run && (op_valid || !u_sched.walk_done_q) && (next_leaf_q != job_size);
    end
    if (in_job_q && (end_count_q != '0)) end_ok = end_ok && (next_leaf_q == job_size);

    // Cycles against the cost of the operations so far. The counters are
    // compared modulo 2^CostW, which a job of at most 2 N_MAX operations
    // never reaches.
    time_ok = !in_job_q
              || ((end_count_q != '0) ? (cycles_q == cost_q + CostW'(4) - CostW'(end_count_q))
                                      : (cycles_q + CostW'(2 * gap_q[0]) + CostW'(gap_q[1]) == cost_q + 1'b1));

    // buffers held by taken jobs, in the order they are freed
    held_ok = (tbuf_turn_q == u_sched.tbuf_next_q) && (tbuf_busy_q == u_sched.tbuf_busy_q)
              && (32'(tbuf_turn_q) < TBUFS) && (32'(map_next_q) < MAPS)
              && (32'(free_map_next_q) < MAPS)
              && (32'(jobs_held_q) == 32'(u_sched.bank_free_valid_q) + 32'(walk_state != 2'd0)
                                      + 32'(u_sched.free_pending_q))
              && (u_sched.bank_free_valid_q == u_sched.map_free_valid_q)
              && (!u_sched.free_wait_q || (u_sched.free_pending_q && (walk_state != 2'd0)))
              && (32'(banks_held_q) == 32'(u_sched.load_count_q) + 32'(jobs_held_q))
              && (loads_ahead_q <= 4'(DESC_DEPTH + MAPS)) && (loads_ahead_q == 4'(u_sched.load_count_q));
  end

  // bank and map of each holder, in free order, follow the turns
  logic held_order_ok;

  always_comb begin
    logic             bank;
    logic [MAP_W-1:0] map;
    logic             pending_late;
    bank          = free_bank_next_q;
    map           = free_map_next_q;
    held_order_ok = 1'b1;
    if (u_sched.bank_free_valid_q) begin
      held_order_ok = held_order_ok && (u_sched.bank_free_bank_q == bank)
                      && (u_sched.map_free_index_q == map);
      bank = !bank;
      map  = (map == MAP_W'(MAPS - 1)) ? '0 : map + 1'b1;
    end
    // A length-error job that passed in the last cycle of a decode frees
    // after that decode, as one that passed earlier in it does.
    pending_late = u_sched.free_wait_q || (walk_state == 2'd3);
    if (u_sched.free_pending_q && !pending_late) begin
      held_order_ok = held_order_ok && (u_sched.free_bank_q == bank) && (u_sched.free_map_q == map);
      bank = !bank;
      map  = (map == MAP_W'(MAPS - 1)) ? '0 : map + 1'b1;
    end
    if (walk_state != 2'd0) begin
      held_order_ok = held_order_ok && (ctx.bank == bank) && (ctx.map == map);
      bank = !bank;
      map  = (map == MAP_W'(MAPS - 1)) ? '0 : map + 1'b1;
    end
    if (u_sched.free_pending_q && pending_late) begin
      held_order_ok = held_order_ok && (u_sched.free_bank_q == bank) && (u_sched.free_map_q == map);
      bank = !bank;
      map  = (map == MAP_W'(MAPS - 1)) ? '0 : map + 1'b1;
    end
    held_order_ok = held_order_ok && (bank == bank_next_q) && (map == map_next_q);
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_job : assume (job_ok);
    m_load : assume (load_ok);
    m_map : assume (!start_now || map_legal(free_map, free_job.k, free_job.pc));
  end

  always_comb begin
    if (rst_n) begin
      f_op_in_job : assert (op_in_job_ok);
      f_op_position : assert (op_position_ok);
      f_op_rows : assert (op_rows_ok);
      f_op_node : assert (op_node_ok);
      f_leaf_type : assert (leaf_type_ok);
      f_gap : assert (gap_ok);
      f_end_leaves : assert (end_leaves_ok);
      f_end_info : assert (end_info_ok);
      f_end_pc : assert (end_pc_ok);
      f_end_time : assert (end_time_ok);
      f_end_when : assert (end_when_ok);
      f_free_pair : assert (free_pair_ok);
      f_free_order : assert (free_order_ok);
      f_tbuf_alloc : assert (tbuf_alloc_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_inv_walk : assert (walk_ok);
      f_inv_end : assert (end_ok);
      f_inv_time : assert (time_ok);
      f_inv_held : assert (held_ok);
      f_inv_held_order : assert (held_order_ok);
    end
  end

  c_two_jobs : cover property (@(posedge clk) rst_n && job_end && (u_sched.tbuf_next_q == 2'd2));

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int jobs_ended = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) if (rst_n && job_end) jobs_ended <= jobs_ended + 1;

  m_job :
  assume property (@(posedge clk) disable iff (!rst_n) job_ok)
  else sva_fail("m_job");
  m_load :
  assume property (@(posedge clk) disable iff (!rst_n) load_ok)
  else sva_fail("m_load");
  m_map :
  assume property (@(posedge clk) disable iff (!rst_n)
      start_now |-> map_legal(free_map, free_job.k, free_job.pc))
  else sva_fail("m_map");

  a_op_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_in_job_ok)
  else sva_fail("a_op_in_job");
  a_op_position :
  assert property (@(posedge clk) disable iff (!rst_n) op_first |-> op_position_ok)
  else sva_fail("a_op_position");
  a_op_rows :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_rows_ok)
  else sva_fail("a_op_rows");
  a_op_node :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_node_ok)
  else sva_fail("a_op_node");
  a_leaf_type :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> leaf_type_ok)
  else sva_fail("a_leaf_type");
  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n) op_info |=> !op_valid ##1 !op_valid)
  else sva_fail("a_gap");
  a_end_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> end_leaves_ok)
  else sva_fail("a_end_leaves");
  a_end_info :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> end_info_ok)
  else sva_fail("a_end_info");
  a_end_pc :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> end_pc_ok)
  else sva_fail("a_end_pc");
  a_end_time :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> end_time_ok)
  else sva_fail("a_end_time");
  a_end_when :
  assert property (@(posedge clk) disable iff (!rst_n) end_when_ok)
  else sva_fail("a_end_when");
  a_free_pair :
  assert property (@(posedge clk) disable iff (!rst_n) free_pair_ok)
  else sva_fail("a_free_pair");
  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n) bank_free_valid |-> free_order_ok)
  else sva_fail("a_free_order");
  a_inv_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_ok)
  else sva_fail("a_inv_walk");
  a_inv_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_ok)
  else sva_fail("a_inv_end");
  a_inv_time :
  assert property (@(posedge clk) disable iff (!rst_n) time_ok)
  else sva_fail("a_inv_time");
  a_inv_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok)
  else sva_fail("a_inv_held");
  a_inv_held_order :
  assert property (@(posedge clk) disable iff (!rst_n) held_order_ok)
  else sva_fail("a_inv_held_order");
  a_tbuf_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> tbuf_alloc_ok)
  else sva_fail("a_tbuf_alloc");

`endif

endmodule

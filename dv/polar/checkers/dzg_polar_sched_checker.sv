// =============================================================================
// dzg_polar_sched_checker.sv : walk order, issue timing and buffer checks
// =============================================================================

/* verilator lint_off SYNCASYNCNET */
module dzg_polar_sched_checker
  import dzg_polar_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk,
    input logic                       rst_n,
    input logic                       construct_sched_job_valid,
    input logic                       sched_construct_job_ready,
    input polar_desc_t                construct_sched_job,
    input logic                       sched_construct_map_free_valid,
    input logic         [  MAP_W-1:0] sched_construct_map_free_index,
    input logic         [  MAP_W-1:0] sched_construct_map_index,
    input logic         [ LEAF_W-1:0] sched_construct_leaf,
    input leaf_type_e                 construct_sched_leaf_type,
    input logic         [STAGE_W-1:0] sched_construct_node_stage,
    input logic         [ LEAF_W-1:0] sched_construct_node_index,
    input logic                       construct_sched_node_rate0,
    input logic                       ingress_sched_load_valid,
    input logic                       ingress_sched_load_bank,
    input logic         [  ERR_W-1:0] ingress_sched_load_err,
    input logic                       sched_ingress_bank_free_valid,
    input logic                       sched_ingress_bank_free_bank,
    input logic                       sched_egress_token_valid,
    input logic                       egress_sched_token_ready,
    input polar_token_t               sched_egress_token,
    input logic                       egress_sched_tbuf_free_valid,
    input logic         [ TBUF_W-1:0] egress_sched_tbuf_free_index,
    input logic                       sched_core_op_valid,
    input polar_op_t                  sched_core_op,
    input polar_ctx_t                 sched_core_ctx,
    input logic                       sched_list_job_start,
    input logic                       sched_list_job_end,
    input logic                       sched_chmem_rd_bank,
    input logic         [  ROW_W-1:0] sched_chmem_rd_row,
    input logic                       sched_regs_busy
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int LeafCountW = LEAF_W + 1;
  localparam int OrderDepth = 8;
  localparam int OrderPtrW = $clog2(OrderDepth);

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && reset_seen;

  // read by a testbench at the end of a run
  int unsigned jobs_checked;
  int unsigned ops_checked;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned op_rows(input logic [STAGE_W-1:0] stage);
    return (int'(stage) > P_LOG) ? (1 << (int'(stage) - P_LOG)) : 1;
  endfunction

  function automatic logic [STAGE_W-1:0] lowest_one(input logic [LeafCountW-1:0] value);
    for (int b = 0; b < LeafCountW; b++) begin
      if (value[b]) return STAGE_W'(b);
    end
    return '0;
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  polar_op_t   op;
  polar_desc_t head;
  logic        head_take;
  logic        head_good;
  logic        token_take;
  logic        op_first;
  logic        op_done;
  logic        op_jump;
  logic        op_info;
  logic        op_pc;

  assign op         = sched_core_op;
  assign head       = construct_sched_job;
  assign head_take  = construct_sched_job_valid && sched_construct_job_ready;
  assign head_good  = head_take && (head.err == ERR_NONE);
  assign token_take = sched_egress_token_valid && egress_sched_token_ready;
  assign op_first   = sched_core_op_valid && (op.row == '0);
  assign op_done    = sched_core_op_valid && op.last;
  assign op_jump    = op_done && (op.kind != OP_STAGE);
  assign op_info    = sched_core_op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_INFO);
  assign op_pc      = sched_core_op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_PC);

  // ===========================================================================
  // Shadow of the walk
  // ===========================================================================

  polar_desc_t                  taken_q;
  logic                         in_job_q;
  logic        [    NLOG_W-1:0] job_n_q;
  logic        [       K_W-1:0] job_k_q;
  logic                         job_pc_q;
  logic        [LeafCountW-1:0] next_leaf_q;
  logic        [   STAGE_W-1:0] next_stage_q;
  logic                         next_g_q;
  logic        [           2:0] end_count_q;
  int unsigned                  info_count_q;
  int unsigned                  pc_count_q;
  int unsigned                  cost_q;
  int unsigned                  cycles_q;
  logic                         map_rate0_q;
  logic        [   STAGE_W-1:0] map_stage_q;
  logic        [    LEAF_W-1:0] map_node_q;
  logic        [    LEAF_W-1:0] map_leaf_q;
  leaf_type_e                   map_type_q;
  logic        [     MAP_W-1:0] map_index_q;
  logic                         rd_bank_q;
  logic        [     ROW_W-1:0] rd_row_q;

  logic        [LeafCountW-1:0] job_size;
  logic        [LeafCountW-1:0] leaf_after;
  int unsigned                  op_cost;

  assign job_size   = LeafCountW'(1) << job_n_q;
  assign leaf_after = next_leaf_q + (LeafCountW'(1) << op.stage);
  assign op_cost    = op_info ? INFO_LEAF_CYCLES : 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= '0;
      in_job_q     <= 1'b0;
      job_n_q      <= '0;
      job_k_q      <= '0;
      job_pc_q     <= 1'b0;
      next_leaf_q  <= '0;
      next_stage_q <= '0;
      next_g_q     <= 1'b0;
      end_count_q  <= '0;
      info_count_q <= 0;
      pc_count_q   <= 0;
      cost_q       <= 0;
      cycles_q     <= 0;
      jobs_checked <= 0;
      ops_checked  <= 0;
    end else begin
      if (head_take) taken_q <= head;

      if (sched_list_job_end) jobs_checked <= jobs_checked + 1;
      if (sched_core_op_valid) ops_checked <= ops_checked + 1;

      if (sched_list_job_start) begin
        in_job_q     <= 1'b1;
        job_n_q      <= sched_core_ctx.n_log;
        job_k_q      <= sched_core_ctx.k;
        job_pc_q     <= taken_q.pc;
        next_leaf_q  <= '0;
        next_stage_q <= STAGE_W'(sched_core_ctx.n_log - 1'b1);
        next_g_q     <= 1'b0;
        end_count_q  <= '0;
        info_count_q <= 0;
        pc_count_q   <= 0;
        cost_q       <= 0;
        cycles_q     <= 1;
      end else begin
        if (sched_list_job_end) in_job_q <= 1'b0;
        cycles_q <= cycles_q + 1;
        if (sched_core_op_valid) cost_q <= cost_q + op_cost;
        if (op_info) info_count_q <= info_count_q + 1;
        if (op_pc) pc_count_q <= pc_count_q + 1;
        if (op_jump) begin
          next_leaf_q  <= leaf_after;
          next_stage_q <= lowest_one(leaf_after);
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

  // map answers and channel address of the cycle before each operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rate0_q <= 1'b0;
      map_stage_q <= '0;
      map_node_q  <= '0;
      map_leaf_q  <= '0;
      map_type_q  <= LEAF_FROZEN;
      map_index_q <= '0;
      rd_bank_q   <= 1'b0;
      rd_row_q    <= '0;
    end else begin
      map_rate0_q <= construct_sched_node_rate0;
      map_stage_q <= sched_construct_node_stage;
      map_node_q  <= sched_construct_node_index;
      map_leaf_q  <= sched_construct_leaf;
      map_type_q  <= construct_sched_leaf_type;
      map_index_q <= sched_construct_map_index;
      rd_bank_q   <= sched_chmem_rd_bank;
      rd_row_q    <= sched_chmem_rd_row;
    end
  end

  // ===========================================================================
  // Walk order
  // ===========================================================================

  a_op_in_job :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid |-> in_job_q && !sched_list_job_start && (end_count_q == '0))
  else $error("sched: operation outside the walk of a job");

  a_op_leaf :
  assert property (@(posedge clk) disable iff (!checks_live)
      op_first |-> op.leaf == next_leaf_q[LEAF_W-1:0])
  else
    $error(
        "sched: operation at leaf %0d, next leaf is %0d", $sampled(op.leaf), $sampled(next_leaf_q)
    );

  a_op_stage :
  assert property (@(posedge clk) disable iff (!checks_live)
      op_first |-> (op.stage == next_stage_q) && (op.g == next_g_q))
  else
    $error(
        "sched: operation at stage %0d g %0b, walk is at stage %0d g %0b",
        $sampled(
            op.stage
        ),
        $sampled(
            op.g
        ),
        $sampled(
            next_stage_q
        ),
        $sampled(
            next_g_q
        )
    );

  a_op_rate0_read :
  assert property (@(posedge clk) disable iff (!checks_live)
      op_first && (op.kind != OP_LEAF) |->
      (map_stage_q == op.stage) && (map_node_q == LEAF_W'(op.leaf >> op.stage))
      && (map_index_q == sched_core_ctx.map) && (map_rate0_q == (op.kind == OP_RATE0)))
  else
    $error(
        "sched: node operation at stage %0d leaf %0d does not follow the rate-0 flag",
        $sampled(
            op.stage
        ),
        $sampled(
            op.leaf
        )
    );

  a_op_leaf_read :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid && (op.kind == OP_LEAF) |->
      (map_leaf_q == op.leaf) && (map_index_q == sched_core_ctx.map) && (map_type_q == op.ltype))
  else $error("sched: leaf %0d issued with a type the map did not give", $sampled(op.leaf));

  a_rows_follow :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid && !op.last |=> sched_core_op_valid
      && (op.row == $past(
      op.row
  ) + 1'b1) && (op.kind == $past(
      op.kind
  )) && (op.g == $past(
      op.g
  )) && (op.stage == $past(
      op.stage
  )) && (op.leaf == $past(
      op.leaf
  )) && (op.root == $past(
      op.root
  )))
  else $error("sched: rows of one operation not issued back to back");

  a_info_gap :
  assert property (@(posedge clk) disable iff (!checks_live)
      op_info |=> !sched_core_op_valid ##1 !sched_core_op_valid)
  else $error("sched: operation within two cycles of an information leaf");

  // ===========================================================================
  // Operation fields
  // ===========================================================================

  a_op_kind :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid |-> (op.kind inside {OP_STAGE, OP_RATE0, OP_LEAF})
      && ((op.kind == OP_LEAF) == (op.stage == '0)))
  else $error("sched: operation kind %0d at stage %0d", $sampled(op.kind), $sampled(op.stage));

  a_op_stage_range :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid |-> (NLOG_W'(op.stage) < job_n_q)
      && (op.root == (NLOG_W'(op.stage) == job_n_q - 1'b1)))
  else
    $error(
        "sched: stage %0d or root flag out of range for n %0d",
        $sampled(
            op.stage
        ),
        $sampled(
            job_n_q
        )
    );

  a_op_rows :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid |-> (int'(op.row) < op_rows(
      op.stage
  )) && (op.last == (int'(op.row) == op_rows(
      op.stage
  ) - 1)))
  else
    $error(
        "sched: row %0d last %0b at stage %0d",
        $sampled(
            op.row
        ),
        $sampled(
            op.last
        ),
        $sampled(
            op.stage
        )
    );

  a_op_leaf_range :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid |-> (LeafCountW'(op.leaf) < job_size)
      && ((LeafCountW'(op.leaf) & ((LeafCountW'(1) << op.stage) - 1'b1)) == '0))
  else
    $error(
        "sched: leaf %0d not the first leaf of a stage %0d node",
        $sampled(
            op.leaf
        ),
        $sampled(
            op.stage
        )
    );

  a_op_ltype :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid && (op.kind == OP_LEAF) |->
      (op.ltype inside {LEAF_FROZEN, LEAF_INFO, LEAF_PC}))
  else $error("sched: leaf type %0d", $sampled(op.ltype));

  a_root_row_read :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid && op.root |-> (rd_row_q == op.row) && (rd_bank_q == sched_core_ctx.bank))
  else
    $error("sched: channel row %0d of a root operation not read a cycle ahead", $sampled(op.row));

  // ===========================================================================
  // Job start and end
  // ===========================================================================

  a_start_gap :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start |-> !in_job_q || sched_list_job_end)
  else $error("sched: job started while another decodes");

  a_end_three :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_end == (in_job_q && (end_count_q == 3'd1)))
  else $error("sched: job end not in the third cycle after the walk");

  a_start_after_take :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start |-> $past(head_good))
  else $error("sched: job start without a descriptor");

  a_ctx_of_desc :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start |-> (sched_core_ctx.n_log == taken_q.n_log) && (sched_core_ctx.k == taken_q.k)
      && (sched_core_ctx.crc11 == taken_q.crc11) && (sched_core_ctx.list_log == taken_q.list_log)
      && (sched_core_ctx.bank == taken_q.bank) && (sched_core_ctx.map == taken_q.map))
  else $error("sched: job context differs from the descriptor");

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!checks_live)
      in_job_q && !sched_list_job_start |-> $stable(
      sched_core_ctx
  ))
  else $error("sched: job context changed during the decode");

  a_info_count :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_end |-> info_count_q == int'(job_k_q))
  else
    $error("sched: %0d information leaves for K = %0d", $sampled(info_count_q), $sampled(job_k_q));

  a_pc_count :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_end |-> pc_count_q == (job_pc_q ? N_PC : 0))
  else $error("sched: %0d parity-check leaves, pc %0b", $sampled(pc_count_q), $sampled(job_pc_q));

  a_leaves_covered :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_end |-> next_leaf_q == job_size)
  else $error("sched: job ended at leaf %0d of %0d", $sampled(next_leaf_q), $sampled(job_size));

  // from the job start to the job end, the job start being the cycle before
  // the first operation
  a_decode_time :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_end |-> cycles_q == cost_q + JOB_END_CYCLES)
  else
    $error(
        "sched: decode took %0d cycles, the cost table gives %0d",
        $sampled(
            cycles_q
        ),
        $sampled(
            cost_q + JOB_END_CYCLES
        )
    );

  a_busy :
  assert property (@(posedge clk) disable iff (!checks_live)
      (in_job_q || sched_list_job_start) |-> sched_regs_busy)
  else $error("sched: busy low while a job decodes");

  a_idle :
  assert property (@(posedge clk) disable iff (!checks_live)
      !in_job_q && !sched_list_job_start |-> !sched_regs_busy)
  else $error("sched: busy high with no job in decode");

  // ===========================================================================
  // Buffers
  // ===========================================================================

  // every job that took a bank and a map, in job order
  logic [OrderDepth-1:0]            held_bank_q;
  logic [OrderDepth-1:0][MAP_W-1:0] held_map_q;
  logic [ OrderPtrW-1:0]            held_wr_q;
  logic [ OrderPtrW-1:0]            held_rd_q;
  logic [   OrderPtrW:0]            held_count_q;
  logic [OrderDepth-1:0]            load_bank_q;
  logic [OrderDepth-1:0][ERR_W-1:0] load_err_q;
  logic [ OrderPtrW-1:0]            load_wr_q;
  logic [ OrderPtrW-1:0]            load_rd_q;
  logic [   OrderPtrW:0]            load_count_q;
  logic [     TBUFS-1:0]            tbuf_held_q;
  logic [    TBUF_W-1:0]            tbuf_turn_q;

  logic                             free_valid;

  assign free_valid = sched_ingress_bank_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_bank_q  <= '0;
      held_map_q   <= '0;
      held_wr_q    <= '0;
      held_rd_q    <= '0;
      held_count_q <= '0;
      load_bank_q  <= '0;
      load_err_q   <= '0;
      load_wr_q    <= '0;
      load_rd_q    <= '0;
      load_count_q <= '0;
      tbuf_held_q  <= '0;
      tbuf_turn_q  <= '0;
    end else begin
      if (head_good) begin
        held_bank_q[held_wr_q] <= head.bank;
        held_map_q[held_wr_q]  <= head.map;
        held_wr_q              <= held_wr_q + 1'b1;
      end
      if (free_valid) held_rd_q <= held_rd_q + 1'b1;
      held_count_q <= held_count_q + (OrderPtrW + 1)'(head_good) - (OrderPtrW + 1)'(free_valid);

      if (ingress_sched_load_valid) begin
        load_bank_q[load_wr_q] <= ingress_sched_load_bank;
        load_err_q[load_wr_q]  <= ingress_sched_load_err;
        load_wr_q              <= load_wr_q + 1'b1;
      end
      if (head_good) load_rd_q <= load_rd_q + 1'b1;
      load_count_q <= load_count_q + (OrderPtrW + 1)'(ingress_sched_load_valid) - (OrderPtrW + 1)'(head_good);

      for (int t = 0; t < TBUFS; t++) begin
        if (sched_list_job_start && (sched_core_ctx.tbuf == TBUF_W'(t))) tbuf_held_q[t] <= 1'b1;
        else if (egress_sched_tbuf_free_valid && (egress_sched_tbuf_free_index == TBUF_W'(t)))
          tbuf_held_q[t] <= 1'b0;
      end
      if (sched_list_job_start) begin
        tbuf_turn_q <= (sched_core_ctx.tbuf == TBUF_W'(TBUFS - 1)) ? '0 : sched_core_ctx.tbuf + 1'b1;
      end
    end
  end

  a_free_pair :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_ingress_bank_free_valid == sched_construct_map_free_valid)
  else $error("sched: bank and map of a job freed apart");

  a_free_held :
  assert property (@(posedge clk) disable iff (!checks_live) free_valid |-> held_count_q != '0)
  else $error("sched: buffer freed with none held");

  a_free_order :
  assert property (@(posedge clk) disable iff (!checks_live)
      free_valid |-> (sched_ingress_bank_free_bank == held_bank_q[held_rd_q])
      && (sched_construct_map_free_index == held_map_q[held_rd_q]))
  else
    $error(
        "sched: freed bank %0d map %0d, job order gives bank %0d map %0d",
        $sampled(
            sched_ingress_bank_free_bank
        ),
        $sampled(
            sched_construct_map_free_index
        ),
        $sampled(
            held_bank_q[held_rd_q]
        ),
        $sampled(
            held_map_q[held_rd_q]
        )
    );

  a_held_limit :
  assert property (@(posedge clk) disable iff (!checks_live) held_count_q <= (OrderPtrW + 1)'(MAPS))
  else $error("sched: more than %0d jobs hold a map", MAPS);

  // loads end in job order, so the oldest report is the head job's
  a_take_loaded :
  assert property (@(posedge clk) disable iff (!checks_live)
      head_good |-> (load_count_q != '0) && (load_bank_q[load_rd_q] == head.bank))
  else $error("sched: job of bank %0d taken without its load report", $sampled(head.bank));

  a_load_limit :
  assert property (@(posedge clk) disable iff (!checks_live)
      load_count_q <= (OrderPtrW + 1)'(DESC_DEPTH + MAPS))
  else $error("sched: more load reports waiting than jobs can hold a descriptor or a map");

  a_start_clean_load :
  assert property (@(posedge clk) disable iff (!checks_live)
      head_good |=> sched_list_job_start == ($past(
      load_err_q[load_rd_q]
  ) == ERR_NONE))
  else $error("sched: job start does not follow the load report");

  a_tbuf_free :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start |-> !tbuf_held_q[sched_core_ctx.tbuf] && (sched_core_ctx.tbuf == tbuf_turn_q))
  else
    $error(
        "sched: traceback buffer %0d allocated out of turn or while held",
        $sampled(
            sched_core_ctx.tbuf
        )
    );

  a_tbuf_release :
  assert property (@(posedge clk) disable iff (!checks_live)
      egress_sched_tbuf_free_valid |-> tbuf_held_q[egress_sched_tbuf_free_index])
  else
    $error(
        "sched: traceback buffer %0d freed while not held", $sampled(egress_sched_tbuf_free_index)
    );

  // ===========================================================================
  // Tokens
  // ===========================================================================

  logic [OrderDepth-1:0][TAG_W-1:0] token_tag_q;
  logic [OrderDepth-1:0][ERR_W-1:0] token_err_q;
  logic [ OrderPtrW-1:0]            token_wr_q;
  logic [ OrderPtrW-1:0]            token_rd_q;
  logic [   OrderPtrW:0]            token_count_q;
  logic [     ERR_W-1:0]            head_token_err;

  assign head_token_err = (head.err != ERR_NONE) ? head.err : load_err_q[load_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_tag_q   <= '0;
      token_err_q   <= '0;
      token_wr_q    <= '0;
      token_rd_q    <= '0;
      token_count_q <= '0;
    end else begin
      if (head_take) begin
        token_tag_q[token_wr_q] <= head.tag;
        token_err_q[token_wr_q] <= head_token_err;
        token_wr_q              <= token_wr_q + 1'b1;
      end
      if (token_take) token_rd_q <= token_rd_q + 1'b1;
      token_count_q <= token_count_q + (OrderPtrW + 1)'(head_take) - (OrderPtrW + 1)'(token_take);
    end
  end

  a_token_order :
  assert property (@(posedge clk) disable iff (!checks_live)
      token_take |-> (token_count_q != '0) && (sched_egress_token.tag == token_tag_q[token_rd_q])
      && (sched_egress_token.err == token_err_q[token_rd_q]))
  else
    $error(
        "sched: token tag %04h err %0d out of job order",
        $sampled(
            sched_egress_token.tag
        ),
        $sampled(
            sched_egress_token.err
        )
    );

  a_token_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_egress_token_valid && !egress_sched_token_ready |=>
      sched_egress_token_valid && $stable(
      sched_egress_token
  ))
  else $error("sched: token withdrawn or changed before it was taken");

  a_token_tbuf :
  assert property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start |-> sched_egress_token_valid && (sched_egress_token.err == ERR_NONE)
      && (sched_egress_token.tbuf == sched_core_ctx.tbuf))
  else $error("sched: token of a started job does not name its traceback buffer");

  // ===========================================================================
  // Head take without needless stalls
  // ===========================================================================

  // A length-error job counts as pending from its take until its buffers
  // are seen freed, one cycle longer than sched holds it.
  logic [OrderDepth-1:0] held_length_q;
  logic [ OrderPtrW:0]   length_pending_q;
  logic                  head_length_err;
  logic                  head_loaded;
  logic                  token_room;
  logic                  walk_open;
  logic                  tbuf_open;

  assign head_loaded     = load_count_q != '0;
  assign head_length_err = load_err_q[load_rd_q] != ERR_NONE;
  assign token_room      = !sched_egress_token_valid || egress_sched_token_ready;
  assign tbuf_open       = !tbuf_held_q[tbuf_turn_q];

  // the walk takes a new job from the second cycle of job end, three cycles
  // after the last operation or five after a last information leaf
  assign walk_open = !sched_list_job_start && (!in_job_q || (end_count_q inside {3'd1, 3'd2}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_length_q    <= '0;
      length_pending_q <= '0;
    end else begin
      if (head_good) held_length_q[held_wr_q] <= head_length_err;
      length_pending_q <= length_pending_q + (OrderPtrW + 1)'(head_good && head_length_err)
          - (OrderPtrW + 1)'(free_valid && held_length_q[held_rd_q]);
    end
  end

  a_start_no_stall :
  assert property (@(posedge clk) disable iff (!checks_live)
      construct_sched_job_valid && (head.err == ERR_NONE) && head_loaded && !head_length_err
      && token_room && tbuf_open && walk_open |-> sched_construct_job_ready)
  else
    $error(
        "sched: job tag %04h not started with its load ended, traceback buffer %0d free and the walk open",
        $sampled(
            head.tag
        ),
        $sampled(
            tbuf_turn_q
        )
    );

  a_header_error_no_stall :
  assert property (@(posedge clk) disable iff (!checks_live)
      construct_sched_job_valid && (head.err != ERR_NONE) && token_room |->
      sched_construct_job_ready)
  else $error("sched: header-error job tag %04h held with room for its token", $sampled(head.tag));

  a_length_error_no_stall :
  assert property (@(posedge clk) disable iff (!checks_live)
      construct_sched_job_valid && (head.err == ERR_NONE) && head_loaded && head_length_err
      && token_room && (length_pending_q == '0) |-> sched_construct_job_ready)
  else
    $error(
        "sched: length-error job tag %04h held with room for its token and no free pending",
        $sampled(
            head.tag
        )
    );

  // The psum beta select has no entry at or above N_MAX, so the held
  // operation must stay inside the build even while no operation is valid.
  a_op_stage_held :
  assert property (@(posedge clk) disable iff (!checks_live) int'(op.stage) < NMAX_LOG)
  else $error("sched: operation register holds stage %0d", $sampled(op.stage));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!checks_live)
      sched_list_job_start && sched_list_job_end);

  c_start_behind_token :
  cover property (@(posedge clk) disable iff (!checks_live)
      head_good && sched_egress_token_valid && egress_sched_token_ready);

  c_start_previous_tbuf_held :
  cover property (@(posedge clk) disable iff (!checks_live)
      head_good && !head_length_err && (tbuf_held_q != '0));

  c_length_error_in_decode :
  cover property (@(posedge clk) disable iff (!checks_live)
      head_take && (head.err == ERR_NONE) && (load_err_q[load_rd_q] != ERR_NONE) && in_job_q);

  c_rate0_root :
  cover property (@(posedge clk) disable iff (!checks_live)
      sched_core_op_valid && op.root && (op.kind == OP_RATE0));

endmodule

bind dzg_polar_sched dzg_polar_sched_checker u_sched_checker (.*);

// =============================================================================
// dzg_polar_sched.sv : polar tree walk, operation issue and job flow
// =============================================================================

module dzg_polar_sched
  import dzg_polar_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       construct_sched_job_valid,
    output logic                       sched_construct_job_ready,
    // e, pc and the rate matching mode stay with construct
    /* verilator lint_off UNUSEDSIGNAL */
    input  polar_desc_t                construct_sched_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       sched_construct_map_free_valid,
    output logic         [  MAP_W-1:0] sched_construct_map_free_index,
    output logic         [  MAP_W-1:0] sched_construct_map_index,
    output logic         [ LEAF_W-1:0] sched_construct_leaf,
    input  leaf_type_e                 construct_sched_leaf_type,
    output logic         [STAGE_W-1:0] sched_construct_node_stage,
    output logic         [ LEAF_W-1:0] sched_construct_node_index,
    input  logic                       construct_sched_node_rate0,
    input  logic                       ingress_sched_load_valid,
    // the bank of a load is the head job's, compared in the checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       ingress_sched_load_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  ERR_W-1:0] ingress_sched_load_err,
    output logic                       sched_ingress_bank_free_valid,
    output logic                       sched_ingress_bank_free_bank,
    output logic                       sched_egress_token_valid,
    input  logic                       egress_sched_token_ready,
    output polar_token_t               sched_egress_token,
    input  logic                       egress_sched_tbuf_free_valid,
    input  logic         [ TBUF_W-1:0] egress_sched_tbuf_free_index,
    output logic                       sched_core_op_valid,
    output polar_op_t                  sched_core_op,
    output polar_ctx_t                 sched_core_ctx,
    output logic                       sched_list_job_start,
    output logic                       sched_list_job_end,
    output logic                       sched_chmem_rd_bank,
    output logic         [  ROW_W-1:0] sched_chmem_rd_row,
    output logic                       sched_regs_busy
);

  // one more bit than a leaf index, so that the walk can reach N
  localparam int WalkLeafW = LEAF_W + 1;
  localparam int StallW = 2;
  localparam logic [StallW-1:0] InfoStall = StallW'(INFO_LEAF_CYCLES - 1);

  // every job with a reported load holds a descriptor entry or a map
  localparam int LoadDepth = 1 << $clog2(DESC_DEPTH + MAPS);
  localparam int LoadPtrW = $clog2(LoadDepth);

  // RUN issues the job's operations, END1 and END2 are the first two cycles
  // of job end, and the third is the cycle after END2
  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_RUN  = 2'd1,
    WALK_END1 = 2'd2,
    WALK_END2 = 2'd3
  } walk_state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [STAGE_W-1:0] trailing_zeros(input logic [WalkLeafW-1:0] value);
    logic [STAGE_W-1:0] count;
    count = STAGE_W'(WalkLeafW - 1);
    for (int b = WalkLeafW - 1; b >= 0; b--) begin
      if (value[b]) count = STAGE_W'(b);
    end
    return count;
  endfunction

  // last row of an operation at a stage: max(1, 2^s / P) rows
  function automatic logic [ROW_W-1:0] last_row(input logic [STAGE_W-1:0] stage);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int s = P_LOG + 1; s < NMAX_LOG; s++) begin
      if (stage == STAGE_W'(s)) row = ROW_W'((1 << (s - P_LOG)) - 1);
    end
    return row;
  endfunction

  // ===========================================================================
  // Loads and traceback buffers
  // ===========================================================================

  logic [LoadDepth-1:0][ERR_W-1:0] load_err_q;
  logic [ LoadPtrW-1:0]            load_wr_q;
  logic [ LoadPtrW-1:0]            load_rd_q;
  logic [   LoadPtrW:0]            load_count_q;
  logic                            load_pop;
  logic [    TBUFS-1:0]            tbuf_busy_q;
  logic [   TBUF_W-1:0]            tbuf_next_q;

  logic                            head_take;
  logic                            job_start;
  logic [   TBUF_W-1:0]            tbuf_after;
  logic                            tbuf_next_busy;

  always_comb begin
    tbuf_next_busy = 1'b0;
    for (int t = 0; t < TBUFS; t++) begin
      if (tbuf_next_q == TBUF_W'(t)) tbuf_next_busy = tbuf_busy_q[t];
    end
  end

  assign tbuf_after = (tbuf_next_q == TBUF_W'(TBUFS - 1)) ? '0 : tbuf_next_q + 1'b1;

  // Load reports come in job order, and a job that ends at its header is
  // reported before the earlier job in its bank has left, so the reports are
  // queued rather than kept per bank.
  assign load_pop   = head_take && (construct_sched_job.err == ERR_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_err_q   <= '0;
      load_wr_q    <= '0;
      load_rd_q    <= '0;
      load_count_q <= '0;
    end else begin
      if (ingress_sched_load_valid) begin
        load_err_q[load_wr_q] <= ingress_sched_load_err;
        load_wr_q             <= load_wr_q + 1'b1;
      end
      if (load_pop) begin
        load_rd_q <= load_rd_q + 1'b1;
      end
      if (ingress_sched_load_valid != load_pop) begin
        load_count_q <= ingress_sched_load_valid ? load_count_q + 1'b1 : load_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_busy_q <= '0;
      tbuf_next_q <= '0;
    end else begin
      for (int t = 0; t < TBUFS; t++) begin
        if (job_start && (tbuf_next_q == TBUF_W'(t))) begin
          tbuf_busy_q[t] <= 1'b1;
        end else if (egress_sched_tbuf_free_valid && (egress_sched_tbuf_free_index == TBUF_W'(t))) begin
          tbuf_busy_q[t] <= 1'b0;
        end
      end
      if (job_start) begin
        tbuf_next_q <= tbuf_after;
      end
    end
  end

  // ===========================================================================
  // Head of the construct queue
  // ===========================================================================

  walk_state_e              walk_state_q;
  polar_ctx_t               ctx_q;
  logic                     token_valid_q;
  polar_token_t             token_q;
  logic                     free_pending_q;

  logic                     token_room;
  logic                     walk_open;
  logic                     head_header_err;
  logic                     head_loaded;
  logic         [ERR_W-1:0] head_load_err;
  logic                     pass_header;
  logic                     pass_length;

  assign token_room      = !token_valid_q || egress_sched_token_ready;
  assign walk_open       = (walk_state_q == WALK_IDLE) || (walk_state_q == WALK_END2);
  assign head_header_err = construct_sched_job.err != ERR_NONE;
  assign head_loaded     = load_count_q != '0;
  assign head_load_err   = load_err_q[load_rd_q];

  // A job rejected at its header holds no bank and no map and passes at once.
  // A job with a length error waits for its load report, then frees its
  // buffers behind the job in decode.
  always_comb begin
    pass_header = construct_sched_job_valid && head_header_err && token_room;
    pass_length = construct_sched_job_valid && !head_header_err && head_loaded
                  && (head_load_err != ERR_NONE) && token_room && !free_pending_q;
    job_start   = construct_sched_job_valid && !head_header_err && head_loaded
                  && (head_load_err == ERR_NONE) && token_room && !tbuf_next_busy && walk_open;
    head_take = pass_header || pass_length || job_start;
  end

  assign sched_construct_job_ready = head_take;

  // ===========================================================================
  // Tokens to egress
  // ===========================================================================

  polar_token_t token_next;

  always_comb begin
    token_next     = '0;
    token_next.tag = construct_sched_job.tag;
    if (pass_header) begin
      token_next.err = construct_sched_job.err;
    end else if (pass_length) begin
      token_next.err = head_load_err;
    end else begin
      token_next.err      = ERR_NONE;
      token_next.a        = construct_sched_job.a;
      token_next.k        = construct_sched_job.k;
      token_next.list_log = construct_sched_job.list_log;
      token_next.tbuf     = tbuf_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_q       <= '0;
    end else begin
      if (head_take) begin
        token_valid_q <= 1'b1;
      end else if (egress_sched_token_ready) begin
        token_valid_q <= 1'b0;
      end
      if (head_take) begin
        token_q <= token_next;
      end
    end
  end

  assign sched_egress_token_valid = token_valid_q;
  assign sched_egress_token       = token_q;

  // ===========================================================================
  // Job context
  // ===========================================================================

  logic job_start_q;
  logic job_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q       <= '0;
      job_start_q <= 1'b0;
    end else begin
      job_start_q <= job_start;
      if (job_start) begin
        ctx_q.n_log    <= construct_sched_job.n_log;
        ctx_q.k        <= construct_sched_job.k;
        ctx_q.crc11    <= construct_sched_job.crc11;
        ctx_q.list_log <= construct_sched_job.list_log;
        ctx_q.bank     <= construct_sched_job.bank;
        ctx_q.map      <= construct_sched_job.map;
        ctx_q.tbuf     <= tbuf_next_q;
      end
    end
  end

  assign sched_core_ctx       = ctx_q;
  assign sched_list_job_start = job_start_q;
  assign sched_list_job_end   = job_end_q;
  assign sched_regs_busy      = (walk_state_q != WALK_IDLE) || job_end_q;

  // ===========================================================================
  // Walk position
  // ===========================================================================

  // The position names the next operation to decide: node (stage, node) with
  // first leaf leaf, and whether that stage is where the walk started with g.
  logic      [WalkLeafW-1:0] walk_leaf_q;
  logic      [  STAGE_W-1:0] walk_stage_q;
  logic      [   LEAF_W-1:0] walk_node_q;
  logic                      walk_g_q;
  logic                      walk_done_q;
  logic      [   StallW-1:0] stall_q;
  logic                      op_valid_q;
  polar_op_t                 op_q;
  logic      [    ROW_W-1:0] op_row_last_q;

  logic      [   NLOG_W-1:0] job_root_stage;
  logic      [WalkLeafW-1:0] job_size;
  logic                      op_more;
  logic                      decide;
  logic                      at_leaf;
  logic                      take_rate0;
  logic                      take_jump;
  logic      [WalkLeafW-1:0] jump_leaf;
  logic      [  STAGE_W-1:0] jump_stage;
  logic      [   LEAF_W-1:0] jump_node;
  logic                      jump_done;
  logic                      walk_finish;

  assign job_root_stage             = ctx_q.n_log - 1'b1;
  assign job_size                   = WalkLeafW'(1) << ctx_q.n_log;

  // map reads straight from the position registers
  assign sched_construct_map_index  = ctx_q.map;
  assign sched_construct_leaf       = walk_leaf_q[LEAF_W-1:0];
  assign sched_construct_node_stage = walk_stage_q;
  assign sched_construct_node_index = walk_node_q;

  // After a leaf or a rate-0 node the walk resumes at the lowest set bit of
  // the next leaf with g. These targets need no map read.
  always_comb begin
    jump_leaf  = walk_leaf_q + (WalkLeafW'(1) << walk_stage_q);
    jump_stage = trailing_zeros(jump_leaf);
    jump_node  = LEAF_W'(jump_leaf >> jump_stage);
    jump_done  = jump_leaf == job_size;
  end

  always_comb begin
    op_more     = op_valid_q && !op_q.last;
    decide      = (walk_state_q == WALK_RUN) && !walk_done_q && !op_more && (stall_q == '0);
    walk_finish = (walk_state_q == WALK_RUN) && walk_done_q && !op_more && (stall_q == '0);
    at_leaf     = walk_stage_q == '0;
    take_rate0  = !at_leaf && construct_sched_node_rate0;
    take_jump   = at_leaf || take_rate0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_leaf_q  <= '0;
      walk_stage_q <= '0;
      walk_node_q  <= '0;
      walk_g_q     <= 1'b0;
      walk_done_q  <= 1'b0;
    end else begin
      if (job_start) begin
        walk_leaf_q  <= '0;
        walk_stage_q <= STAGE_W'(construct_sched_job.n_log - 1'b1);
        walk_node_q  <= '0;
        walk_g_q     <= 1'b0;
        walk_done_q  <= 1'b0;
      end else if (decide && take_jump) begin
        walk_leaf_q  <= jump_leaf;
        walk_stage_q <= jump_stage;
        walk_node_q  <= jump_node;
        walk_g_q     <= 1'b1;
        walk_done_q  <= jump_done;
      end else if (decide) begin
        walk_stage_q <= walk_stage_q - 1'b1;
        walk_node_q  <= {walk_node_q[LEAF_W-2:0], 1'b0};
        walk_g_q     <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Operation issue
  // ===========================================================================

  polar_op_t             op_decided;
  polar_op_t             op_next;
  logic      [ROW_W-1:0] row_last;
  logic                  info_leaf;

  always_comb begin
    row_last         = last_row(walk_stage_q);
    info_leaf        = at_leaf && (construct_sched_leaf_type == LEAF_INFO);

    op_decided.kind  = at_leaf ? OP_LEAF : (take_rate0 ? OP_RATE0 : OP_STAGE);
    op_decided.g     = walk_g_q;
    op_decided.root  = walk_stage_q == STAGE_W'(job_root_stage);
    op_decided.stage = walk_stage_q;
    op_decided.row   = '0;
    op_decided.last  = row_last == '0;
    op_decided.leaf  = walk_leaf_q[LEAF_W-1:0];
    op_decided.ltype = at_leaf ? construct_sched_leaf_type : LEAF_FROZEN;

    op_next          = op_q;
    op_next.row      = op_q.row + 1'b1;
    op_next.last     = op_next.row == op_row_last_q;
    if (!op_more) begin
      op_next = op_decided;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q    <= 1'b0;
      op_q          <= '0;
      op_row_last_q <= '0;
      stall_q       <= '0;
    end else begin
      op_valid_q <= op_more || decide;
      if (op_more || decide) begin
        op_q <= op_next;
      end
      if (decide) begin
        op_row_last_q <= row_last;
      end
      if (decide && info_leaf) begin
        stall_q <= InfoStall;
      end else if (stall_q != '0) begin
        stall_q <= stall_q - 1'b1;
      end
    end
  end

  assign sched_core_op_valid = op_valid_q;
  assign sched_core_op       = op_q;

  // chmem registers the row of the next operation; only root rows use it
  assign sched_chmem_rd_bank = ctx_q.bank;
  assign sched_chmem_rd_row  = op_more ? op_q.row + 1'b1 : '0;

  // ===========================================================================
  // Job end and buffer release
  // ===========================================================================

  // A length-error job that passes while an earlier job decodes frees its
  // buffers after that job's, to keep every free in job order.
  logic             free_wait_q;
  logic             free_bank_q;
  logic [MAP_W-1:0] free_map_q;
  logic             bank_free_valid_q;
  logic             bank_free_bank_q;
  logic             map_free_valid_q;
  logic [MAP_W-1:0] map_free_index_q;

  logic             end_free;
  logic             pending_free;
  logic             job_holding;

  always_comb begin
    end_free     = walk_state_q == WALK_END2;
    pending_free = free_pending_q && !free_wait_q && !end_free;
    job_holding  = (walk_state_q == WALK_RUN) || (walk_state_q == WALK_END1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      job_end_q    <= 1'b0;
    end else begin
      job_end_q <= end_free;
      if (job_start) begin
        walk_state_q <= WALK_RUN;
      end else if (walk_finish) begin
        walk_state_q <= WALK_END1;
      end else if (walk_state_q == WALK_END1) begin
        walk_state_q <= WALK_END2;
      end else if (walk_state_q == WALK_END2) begin
        walk_state_q <= WALK_IDLE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending_q <= 1'b0;
      free_wait_q    <= 1'b0;
      free_bank_q    <= 1'b0;
      free_map_q     <= '0;
    end else begin
      if (pass_length) begin
        free_pending_q <= 1'b1;
      end else if (pending_free) begin
        free_pending_q <= 1'b0;
      end
      if (pass_length) begin
        free_wait_q <= job_holding;
      end else if (end_free) begin
        free_wait_q <= 1'b0;
      end
      if (pass_length) begin
        free_bank_q <= construct_sched_job.bank;
        free_map_q  <= construct_sched_job.map;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free_valid_q <= 1'b0;
      bank_free_bank_q  <= 1'b0;
      map_free_valid_q  <= 1'b0;
      map_free_index_q  <= '0;
    end else begin
      bank_free_valid_q <= end_free || pending_free;
      map_free_valid_q  <= end_free || pending_free;
      if (end_free) begin
        bank_free_bank_q <= ctx_q.bank;
        map_free_index_q <= ctx_q.map;
      end else if (pending_free) begin
        bank_free_bank_q <= free_bank_q;
        map_free_index_q <= free_map_q;
      end
    end
  end

  assign sched_ingress_bank_free_valid  = bank_free_valid_q;
  assign sched_ingress_bank_free_bank   = bank_free_bank_q;
  assign sched_construct_map_free_valid = map_free_valid_q;
  assign sched_construct_map_free_index = map_free_index_q;

endmodule

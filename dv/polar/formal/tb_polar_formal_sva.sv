// =============================================================================
// tb_polar_formal_sva.sv : polar formal harness properties under random stimulus
// =============================================================================

/* verilator lint_off DECLFILENAME */
module tb;
  /* verilator lint_on DECLFILENAME */
  import dzg_polar_pkg::*;

  // ===========================================================================
  // Clock, reset and run length
  // ===========================================================================

  localparam int CYCLES      = 20000;
  localparam int MIN_JOBS    = 100;
  localparam int MIN_DECODED = 40;

  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ===========================================================================
  // Output beat register
  // ===========================================================================

  logic       pk_in_valid;
  logic [7:0] pk_in_data;
  logic       pk_in_last;
  logic       pk_in_user;
  logic [7:0] pk_in_close_data;
  logic       pk_in_flush;
  logic       pk_tready;

  dzg_beat_packer_formal u_packer (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_in_valid     (pk_in_valid),
      .free_in_data      (pk_in_data),
      .free_in_last      (pk_in_last),
      .free_in_user      (pk_in_user),
      .free_in_close_data(pk_in_close_data),
      .free_in_flush     (pk_in_flush),
      .free_tready       (pk_tready)
  );

  // flushes come in bursts of a few cycles, as a soft reset holds them
  int flush_left;

  always @(negedge clk) begin
    if (flush_left > 0) flush_left <= flush_left - 1;
    else if (chance(2)) flush_left <= $urandom_range(1, 6);
    pk_in_flush      <= flush_left > 0;
    pk_in_valid      <= chance(60);
    pk_in_data       <= 8'($urandom);
    pk_in_last       <= chance(30);
    pk_in_user       <= chance(50);
    pk_in_close_data <= 8'($urandom);
    pk_tready        <= chance(60);
  end

  // ===========================================================================
  // Pointer table
  // ===========================================================================

  logic                          ptr_stage_valid;
  logic [ STAGE_W-1:0]           ptr_stage;
  logic                          ptr_fork_valid;
  logic [   L_MAX-1:0][SLOT_W-1:0] ptr_fork_parent;

  dzg_polar_ptr_formal u_ptr (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_stage_valid(ptr_stage_valid),
      .free_stage      (ptr_stage),
      .free_fork_valid (ptr_fork_valid),
      .free_fork_parent(ptr_fork_parent)
  );

  // a fork never meets a stage operation
  always @(negedge clk) begin
    logic fork_now;
    fork_now = chance(20);
    ptr_fork_valid  <= fork_now;
    ptr_stage_valid <= !fork_now && chance(60);
    ptr_stage       <= STAGE_W'($urandom_range(NMAX_LOG - 1));
    for (int l = 0; l < L_MAX; l++) ptr_fork_parent[l] <= SLOT_W'($urandom_range(L_MAX - 1));
  end

  // ===========================================================================
  // Walk harness
  // ===========================================================================

  logic                    walk_job_valid;
  polar_desc_t             walk_job;
  leaf_type_e [N_MAX-1:0]  walk_map;
  logic                    walk_load_valid;
  logic       [ERR_W-1:0]  walk_load_err;
  logic                    walk_token_ready;
  logic                    walk_tbuf_free;

  dzg_polar_walk_formal u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (walk_job_valid),
      .free_job        (walk_job),
      .free_map        (walk_map),
      .free_load_valid (walk_load_valid),
      .free_load_err   (walk_load_err),
      .free_token_ready(walk_token_ready),
      .free_tbuf_free  (walk_tbuf_free)
  );

  // ===========================================================================
  // Order harness
  // ===========================================================================

  logic                    order_job_valid;
  polar_desc_t             order_job;
  leaf_type_e              order_leaf_type;
  logic                    order_rate0;
  logic                    order_load_valid;
  logic       [ERR_W-1:0]  order_load_err;
  logic       [SLOT_W-1:0] order_result_slot;
  logic     [TB_ROW_W-1:0] order_row_data;
  logic                    order_tready;

  dzg_polar_order_formal u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (order_job_valid),
      .free_job        (order_job),
      .free_leaf_type  (order_leaf_type),
      .free_rate0      (order_rate0),
      .free_load_valid (order_load_valid),
      .free_load_err   (order_load_err),
      .free_result_slot(order_result_slot),
      .free_row_data   (order_row_data),
      .free_tready     (order_tready)
  );

  // ===========================================================================
  // List harness
  // ===========================================================================

  logic                            list_job_start;
  logic                            list_job_end;
  polar_ctx_t                      list_ctx;
  logic                            list_op_valid;
  polar_op_t                       list_op;
  logic [L_MAX-1:0][LLR_W-1:0]     list_leaf_llr;
  logic [L_MAX-1:0][PEN_W-1:0]     list_rate0_pen;

  dzg_polar_list_formal u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_job_start(list_job_start),
      .free_job_end  (list_job_end),
      .free_ctx      (list_ctx),
      .free_op_valid (list_op_valid),
      .free_op       (list_op),
      .free_leaf_llr (list_leaf_llr),
      .free_rate0_pen(list_rate0_pen)
  );

  // Jobs restart when their leaf budget runs low. Leaf LLRs are often
  // small, so that candidates tie.
  always @(negedge clk) begin
    int        leaves;
    polar_op_t op;
    op = '0;
    list_job_start <= 1'b0;
    list_job_end   <= 1'b0;
    list_op_valid  <= 1'b0;
    list_ctx       <= '0;
    if (rst_n && u_list.quiet && (!u_list.started_q || (int'(u_list.budget_q) > N_MAX - 4)
                                  || chance(1))) begin
      list_job_start    <= 1'b1;
      list_job_end      <= u_list.started_q;
      list_ctx.list_log <= LLOG_W'($urandom_range($clog2(L_MAX)));
    end else if (rst_n && u_list.started_q && (u_list.info_q == '0) && chance(70)) begin
      op.kind  = op_kind_e'($urandom_range(2));
      op.stage = (op.kind == OP_LEAF) ? '0 : STAGE_W'($urandom_range(1, NMAX_LOG - 1));
      op.ltype = leaf_type_e'($urandom_range(2));
      if (u_list.rate0_q[0] && (op.ltype == LEAF_INFO)) op.ltype = LEAF_FROZEN;
      op.last  = chance(60);
      op.leaf  = LEAF_W'($urandom);
      leaves   = (op.kind == OP_STAGE) ? 0 : (op.kind == OP_LEAF) ? 1
                 : (int'(op.stage) < P_LOG) ? (1 << op.stage) : P;
      list_op <= op;
      if (int'(u_list.budget_q) + leaves <= N_MAX) list_op_valid <= 1'b1;
    end
    for (int l = 0; l < L_MAX; l++) begin
      list_leaf_llr[l] <= chance(50) ? LLR_W'($urandom_range(7) - 3)
                          : LLR_W'($urandom_range(2 * LLR_MAX) - LLR_MAX);
      list_rate0_pen[l] <= PEN_W'($urandom_range(LLR_MAX * int'(u_list.rate0_leaves_q[1])));
    end
  end

  // ===========================================================================
  // Channel bank harness
  // ===========================================================================

  logic         bank_tvalid;
  logic [127:0] bank_tdata;
  logic         bank_tlast;
  logic         bank_desc_ready;
  logic         bank_release;

  dzg_polar_bank_formal u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_tvalid    (bank_tvalid),
      .free_tdata     (bank_tdata),
      .free_tlast     (bank_tlast),
      .free_desc_ready(bank_desc_ready),
      .free_release   (bank_release)
  );

  // Jobs of a header and N_MAX / 16 LLR beats, some cut short at or after
  // the header, some too long, some with a bad header
  typedef struct packed {
    logic [127:0] data;
    logic         last;
  } stream_beat_t;

  stream_beat_t stream_queue[$];

  function automatic void draw_stream_job();
    polar_header_t header;
    int            beats;
    int            length;
    header      = '0;
    header.tag  = TAG_W'($urandom);
    header.a    = FIELD_W'(chance(10) ? 5 : $urandom_range(A_MIN, A_CRC6_MAX));
    header.e    = FIELD_W'($urandom_range(int'(header.a) + 6 + N_PC, 2 * N_MAX));
    header.list = 8'(1 << $urandom_range($clog2(L_MAX)));
    beats       = N_MAX / BEAT_LLRS;
    length      = beats;
    if (chance(10)) length = $urandom_range(0, beats - 1);
    else if (chance(10)) length = beats + 1;
    stream_queue.push_back('{data: 128'(header), last: length == 0});
    for (int b = 1; b <= length; b++) begin
      stream_queue.push_back('{data: {$urandom, $urandom, $urandom, $urandom}, last: b == length});
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && bank_tvalid && u_bank.tready) void'(stream_queue.pop_front());
    if (stream_queue.size() == 0) draw_stream_job();
    bank_tvalid     <= rst_n && chance(80);
    bank_tdata      <= stream_queue[0].data;
    bank_tlast      <= stream_queue[0].last;
    bank_desc_ready <= chance(60);
    bank_release    <= chance(20);
  end

  // ===========================================================================
  // Job draw
  // ===========================================================================

  logic [ERR_W-1:0] header_errs[4] = '{ERR_A, ERR_E, ERR_LIST, ERR_RESERVED};
  logic [ERR_W-1:0] load_errs[3] = '{ERR_NONE, ERR_SHORT, ERR_LONG};

  function automatic polar_desc_t draw_job(input logic bank, input logic [MAP_W-1:0] map,
                                           input int k_min);
    polar_desc_t job;
    job          = '0;
    job.tag      = TAG_W'($urandom);
    job.err      = chance(20) ? header_errs[$urandom_range(3)] : ERR_NONE;
    job.n_log    = NLOG_W'(NMAX_LOG);
    job.pc       = chance(50);
    job.k        = K_W'($urandom_range(k_min, N_MAX - (job.pc ? N_PC : 0)));
    job.a        = A_W'($urandom_range(1, int'(job.k)));
    job.list_log = LLOG_W'($urandom_range($clog2(L_MAX)));
    job.bank     = bank;
    job.map      = map;
    return job;
  endfunction

  function automatic leaf_type_e [N_MAX-1:0] draw_map(input polar_desc_t job);
    leaf_type_e [N_MAX-1:0] map;
    int                     place;
    int                     left;
    map = '{default: LEAF_FROZEN};
    left = int'(job.k) + (job.pc ? N_PC : 0);
    // information leaves sit mostly at the high positions, as in a real code
    while (left > 0) begin
      place = chance(70) ? $urandom_range(N_MAX / 2, N_MAX - 1) : $urandom_range(N_MAX - 1);
      if (map[place] == LEAF_FROZEN) begin
        map[place] = (left > int'(job.k)) ? LEAF_PC : LEAF_INFO;
        left--;
      end
    end
    return map;
  endfunction

  // ===========================================================================
  // Walk and order stimulus
  // ===========================================================================

  logic walk_took;
  logic order_took;

  always @(posedge clk) begin
    walk_took  <= u_walk.head_take;
    order_took <= u_order.head_take;
  end

  // The bank and map turns have already moved past a take at the last edge,
  // and a descriptor that waits keeps its own.
  always @(negedge clk) begin
    polar_desc_t      job;
    logic [ERR_W-1:0] load_err;
    if (!rst_n) begin
      walk_job_valid  <= 1'b0;
      order_job_valid <= 1'b0;
    end else begin
      if (walk_took || !walk_job_valid) begin
        job = draw_job(u_walk.bank_next_q, u_walk.map_next_q, 1);
        walk_job_valid <= chance(40);
        walk_job       <= job;
        walk_map       <= draw_map(job);
      end
      if (order_took || !order_job_valid) begin
        order_job_valid <= chance(40);
        order_job       <= draw_job(u_order.bank_next_q, u_order.map_next_q, 1);
      end
    end
    load_err           = chance(70) ? ERR_NONE : load_errs[$urandom_range(1, 2)];
    walk_load_err     <= load_err;
    walk_load_valid   <= ((u_walk.banks_held_q < 4'd2) || (load_err == ERR_SHORT))
                         && (u_walk.loads_ahead_q < 4'(DESC_DEPTH + MAPS)) && chance(30);
    walk_token_ready  <= chance(70);
    walk_tbuf_free    <= chance(30);
    load_err           = chance(70) ? ERR_NONE : load_errs[$urandom_range(1, 2)];
    order_load_err    <= load_err;
    order_load_valid  <= ((u_order.banks_held_q < 4'd2) || (load_err == ERR_SHORT))
                         && (u_order.loads_ahead_q < 4'(DESC_DEPTH + MAPS)) && chance(30);
    order_leaf_type   <= leaf_type_e'($urandom_range(2));
    order_rate0       <= chance(30);
    order_result_slot <= SLOT_W'($urandom);
    order_row_data    <= TB_ROW_W'($urandom);
    order_tready      <= chance(60);
  end

  // ===========================================================================
  // Construct harness
  // ===========================================================================

  logic        construct_desc_valid;
  polar_desc_t construct_desc;
  logic        construct_job_ready;
  logic        construct_release;

  dzg_polar_construct_formal u_construct (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_desc_valid(construct_desc_valid),
      .free_desc      (construct_desc),
      .free_job_ready (construct_job_ready),
      .free_release   (construct_release)
  );

  logic construct_took;

  always @(posedge clk) construct_took <= u_construct.desc_take;

  always @(negedge clk) begin
    if (!rst_n) begin
      construct_desc_valid <= 1'b0;
    end else if (construct_took || !construct_desc_valid) begin
      construct_desc_valid <= chance(50);
      construct_desc       <= draw_job(1'($urandom), '0, 1);
    end
    construct_job_ready <= chance(40);
    construct_release   <= chance(15);
  end

  // ===========================================================================
  // Release harness, output always ready
  // ===========================================================================

  logic                    release_job_valid;
  polar_desc_t             release_job;
  leaf_type_e              release_leaf_type;
  logic                    release_rate0;
  logic                    release_load_valid;
  logic       [ERR_W-1:0]  release_load_err;
  logic       [SLOT_W-1:0] release_result_slot;
  logic     [TB_ROW_W-1:0] release_row_data;

  dzg_polar_release_formal u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (release_job_valid),
      .free_job        (release_job),
      .free_leaf_type  (release_leaf_type),
      .free_rate0      (release_rate0),
      .free_load_valid (release_load_valid),
      .free_load_err   (release_load_err),
      .free_result_slot(release_result_slot),
      .free_row_data   (release_row_data)
  );

  logic release_took;

  always @(posedge clk) release_took <= u_release.u_order.head_take;

  always @(negedge clk) begin
    logic [ERR_W-1:0] load_err;
    if (!rst_n) begin
      release_job_valid <= 1'b0;
    end else if (release_took || !release_job_valid) begin
      release_job_valid <= chance(40);
      release_job       <= draw_job(u_release.u_order.bank_next_q, u_release.u_order.map_next_q, 1);
    end
    load_err             = chance(70) ? ERR_NONE : load_errs[$urandom_range(1, 2)];
    release_load_err    <= load_err;
    release_load_valid  <= ((u_release.u_order.banks_held_q < 4'd2) || (load_err == ERR_SHORT))
                           && (u_release.u_order.loads_ahead_q < 4'(DESC_DEPTH + MAPS)) && chance(30);
    release_leaf_type   <= leaf_type_e'($urandom_range(2));
    release_rate0       <= chance(30);
    release_result_slot <= SLOT_W'($urandom);
    release_row_data    <= TB_ROW_W'($urandom);
  end

  // ===========================================================================
  // Decode free harness
  // ===========================================================================

  logic                    decode_job_valid;
  polar_desc_t             decode_job;
  leaf_type_e [N_MAX-1:0]  decode_map;
  logic                    decode_load_valid;
  logic       [ERR_W-1:0]  decode_load_err;
  logic                    decode_token_ready;
  logic                    decode_tbuf_free;

  dzg_polar_decode_free_formal u_decode (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (decode_job_valid),
      .free_job        (decode_job),
      .free_map        (decode_map),
      .free_load_valid (decode_load_valid),
      .free_load_err   (decode_load_err),
      .free_token_ready(decode_token_ready),
      .free_tbuf_free  (decode_tbuf_free)
  );

  logic decode_took;

  always @(posedge clk) decode_took <= u_decode.u_walk.head_take;

  always @(negedge clk) begin
    polar_desc_t      job;
    logic [ERR_W-1:0] load_err;
    if (!rst_n) begin
      decode_job_valid <= 1'b0;
    end else if (decode_took || !decode_job_valid) begin
      job = draw_job(u_decode.u_walk.bank_next_q, u_decode.u_walk.map_next_q, 1);
      decode_job_valid <= chance(40);
      decode_job       <= job;
      decode_map       <= draw_map(job);
    end
    load_err            = chance(70) ? ERR_NONE : load_errs[$urandom_range(1, 2)];
    decode_load_err    <= load_err;
    decode_load_valid  <= ((u_decode.u_walk.banks_held_q < 4'd2) || (load_err == ERR_SHORT))
                          && (u_decode.u_walk.loads_ahead_q < 4'(DESC_DEPTH + MAPS)) && chance(30);
    decode_token_ready <= chance(70);
    decode_tbuf_free   <= chance(30);
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);

    errors += u_packer.sva_failures + u_ptr.sva_failures + u_walk.sva_failures
              + u_order.sva_failures + u_list.sva_failures + u_bank.sva_failures
              + u_construct.sva_failures + u_release.sva_failures + u_release.u_order.sva_failures
              + u_decode.sva_failures + u_decode.u_walk.sva_failures;
    if (u_decode.frees < MIN_JOBS) begin
      $error("decode free harness: %0d frees, below %0d", u_decode.frees, MIN_JOBS);
      errors++;
    end
    if (u_construct.builds < MIN_JOBS) begin
      $error("construct harness: %0d builds, below %0d", u_construct.builds, MIN_JOBS);
      errors++;
    end
    if ((u_release.traces < MIN_DECODED) || (u_release.halves < MIN_DECODED)) begin
      $error("release harness: %0d traceback frees, %0d payload half frees, below %0d",
             u_release.traces, u_release.halves, MIN_DECODED);
      errors++;
    end
    if (u_bank.loads < MIN_JOBS) begin
      $error("bank harness: %0d loads, below %0d", u_bank.loads, MIN_JOBS);
      errors++;
    end
    if (u_list.commits < MIN_DECODED * 10) begin
      $error("list harness: %0d commits, below %0d", u_list.commits, MIN_DECODED * 10);
      errors++;
    end
    if (u_walk.jobs_ended < MIN_JOBS) begin
      $error("walk harness: %0d jobs ended, below %0d", u_walk.jobs_ended, MIN_JOBS);
      errors++;
    end
    if ((u_order.statuses < MIN_JOBS) || (u_order.decoded < MIN_DECODED)) begin
      $error("order harness: %0d status beats, %0d decoded, below %0d and %0d",
             u_order.statuses, u_order.decoded, MIN_JOBS, MIN_DECODED);
      errors++;
    end
    $display("walk jobs %0d, order status beats %0d (%0d decoded), list commits %0d, loads %0d",
             u_walk.jobs_ended, u_order.statuses, u_order.decoded, u_list.commits, u_bank.loads);
    $display("construct builds %0d, release traceback frees %0d, payload half frees %0d, decode frees %0d",
             u_construct.builds, u_release.traces, u_release.halves, u_decode.frees);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule

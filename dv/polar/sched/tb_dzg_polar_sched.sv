// =============================================================================
// tb_dzg_polar_sched.sv : sched against ingress, construct and egress models
// =============================================================================

module tb;
  import dzg_polar_pkg::*;

  localparam int MaxJobs = 256;
  localparam int MaxOps = 262144;
  localparam int Watchdog = 2000000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;

  logic                       job_valid = 1'b0;
  logic                       job_ready;
  polar_desc_t                job_desc = '0;
  logic                       map_free_valid;
  logic         [  MAP_W-1:0] map_free_index;
  logic         [  MAP_W-1:0] map_index;
  logic         [ LEAF_W-1:0] map_leaf;
  leaf_type_e                 map_leaf_type;
  logic         [STAGE_W-1:0] map_stage;
  logic         [ LEAF_W-1:0] map_node;
  logic                       map_rate0;
  logic                       load_valid = 1'b0;
  logic                       load_bank = 1'b0;
  logic         [  ERR_W-1:0] load_err = '0;
  logic                       bank_free_valid;
  logic                       bank_free_bank;
  logic                       token_valid;
  logic                       token_ready = 1'b0;
  polar_token_t               token;
  logic                       tbuf_free_valid = 1'b0;
  logic         [ TBUF_W-1:0] tbuf_free_index = '0;
  logic                       op_valid;
  polar_op_t                  op;
  polar_ctx_t                 ctx;
  logic                       job_start;
  logic                       job_end;
  logic                       rd_bank;
  logic         [  ROW_W-1:0] rd_row;
  logic                       busy;

  always #1 clk = !clk;

  dzg_polar_sched dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .construct_sched_job_valid     (job_valid),
      .sched_construct_job_ready     (job_ready),
      .construct_sched_job           (job_desc),
      .sched_construct_map_free_valid(map_free_valid),
      .sched_construct_map_free_index(map_free_index),
      .sched_construct_map_index     (map_index),
      .sched_construct_leaf          (map_leaf),
      .construct_sched_leaf_type     (map_leaf_type),
      .sched_construct_node_stage    (map_stage),
      .sched_construct_node_index    (map_node),
      .construct_sched_node_rate0    (map_rate0),
      .ingress_sched_load_valid      (load_valid),
      .ingress_sched_load_bank       (load_bank),
      .ingress_sched_load_err        (load_err),
      .sched_ingress_bank_free_valid (bank_free_valid),
      .sched_ingress_bank_free_bank  (bank_free_bank),
      .sched_egress_token_valid      (token_valid),
      .egress_sched_token_ready      (token_ready),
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

  // ===========================================================================
  // Settings and vectors
  // ===========================================================================

  string       vector_path = "vec.txt";
  string       test_name = "sched";
  bit          fast = 0;
  int unsigned ready_percent = 60;
  int unsigned load_delay_max = 200;
  int unsigned tbuf_delay_max = 600;
  int unsigned construct_delay_max = 300;

  int          job_count;
  int          job_tag                   [MaxJobs];
  int          job_err                   [MaxJobs];
  int          job_load_err              [MaxJobs];
  int          job_a                     [MaxJobs];
  int          job_k                     [MaxJobs];
  int          job_n_log                 [MaxJobs];
  int          job_crc11                 [MaxJobs];
  int          job_pc                    [MaxJobs];
  int          job_pc_wm                 [MaxJobs];
  int          job_mode                  [MaxJobs];
  int          job_list_log              [MaxJobs];
  int          job_cycles                [MaxJobs];
  int          job_op_first              [MaxJobs];
  int          job_op_count              [MaxJobs];
  string       job_leaves                [MaxJobs];
  polar_op_t   expected_ops              [ MaxOps];

  int          errors = 0;
  longint      cycle = 0;

  task automatic fail(input string message);
    errors++;
    $error("TB %s", message);
  endtask

  task automatic read_vectors();
    int    fd;
    int    count;
    int    ops;
    int    fields   [14];
    int    op_fields[ 8];
    string word;
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "TB cannot open %s", vector_path);
    count = $fscanf(fd, "jobs %d\n", job_count);
    if ((count != 1) || (job_count > MaxJobs)) $fatal(1, "TB bad job count in %s", vector_path);
    ops = 0;
    for (int j = 0; j < job_count; j++) begin
      count = $fscanf(
          fd,
          "job %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[13],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12]
      );
      if (count != 14) $fatal(1, "TB bad job line %0d", j);
      job_tag[j]      = fields[0];
      job_err[j]      = fields[1];
      job_load_err[j] = fields[2];
      job_a[j]        = fields[3];
      job_k[j]        = fields[4];
      job_n_log[j]    = fields[5];
      job_crc11[j]    = fields[6];
      job_pc[j]       = fields[7];
      job_pc_wm[j]    = fields[8];
      job_mode[j]     = fields[9];
      job_list_log[j] = fields[10];
      job_cycles[j]   = fields[11];
      job_op_count[j] = fields[12];
      job_op_first[j] = ops;
      if (job_err[j] == 0) begin
        count = $fscanf(fd, "leaves %s\n", word);
        if ((count != 1) || (word.len() != (1 << job_n_log[j])))
          $fatal(1, "TB bad leaves of job %0d", j);
        job_leaves[j] = word;
      end
      for (int o = 0; o < job_op_count[j]; o++) begin
        count = $fscanf(
            fd,
            "op %d %d %d %d %d %d %d %d\n",
            op_fields[0],
            op_fields[1],
            op_fields[2],
            op_fields[3],
            op_fields[4],
            op_fields[5],
            op_fields[6],
            op_fields[7]
        );
        if ((count != 8) || (ops >= MaxOps)) $fatal(1, "TB bad operation %0d of job %0d", o, j);
        expected_ops[ops].kind  = op_kind_e'(op_fields[0]);
        expected_ops[ops].g     = 1'(op_fields[1]);
        expected_ops[ops].root  = 1'(op_fields[2]);
        expected_ops[ops].stage = STAGE_W'(op_fields[3]);
        expected_ops[ops].row   = ROW_W'(op_fields[4]);
        expected_ops[ops].last  = 1'(op_fields[5]);
        expected_ops[ops].leaf  = LEAF_W'(op_fields[6]);
        expected_ops[ops].ltype = leaf_type_e'(op_fields[7]);
        ops++;
      end
    end
    $fclose(fd);
  endtask

  function automatic int unsigned chance(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit);
  endfunction

  // ===========================================================================
  // Construct model: three maps and their reads
  // ===========================================================================

  leaf_type_e maps_leaf       [MAPS] [   N_MAX];
  logic       maps_rate0      [MAPS] [NMAX_LOG] [N_MAX];
  logic       map_held        [MAPS];
  int         map_turn = 0;
  int         map_version = 0;

  task automatic build_map(input int map, input int j);
    int size;
    map_version++;
    size = 1 << job_n_log[j];
    for (int leaf = 0; leaf < N_MAX; leaf++) begin
      maps_leaf[map][leaf] = (leaf < size) ? leaf_type_e'(job_leaves[j][leaf] - "0") : LEAF_FROZEN;
    end
    for (int node = 0; node < N_MAX; node++)
      maps_rate0[map][0][node] = maps_leaf[map][node] == LEAF_FROZEN;
    for (int stage = 1; stage < NMAX_LOG; stage++) begin
      for (int node = 0; node < (N_MAX >> stage); node++) begin
        maps_rate0[map][stage][node] = maps_rate0[map][stage-1][2*node] && maps_rate0[map][stage-1][2*node+1];
      end
    end
  endtask

  always @(map_index, map_leaf, map_stage, map_node, map_version) begin
    map_leaf_type = maps_leaf[map_index][map_leaf];
    map_rate0     = 1'bx;
    if ((map_stage != '0) && (int'(map_stage) < NMAX_LOG))
      map_rate0 = maps_rate0[map_index][map_stage][map_node];
  end

  // ===========================================================================
  // Job flow: banks, maps, descriptors and load reports
  // ===========================================================================

  int          bank_users     [BANKS];
  int          bank_turn = 0;
  polar_desc_t desc_queue     [    $];
  longint      desc_time      [    $];
  int          load_queue_bank[    $];
  int          load_queue_err [    $];
  longint      load_queue_time[    $];
  int          order          [    $];
  int          started        [    $];

  initial begin
    for (int b = 0; b < BANKS; b++) bank_users[b] = 0;
    for (int m = 0; m < MAPS; m++) map_held[m] = 1'b0;
  end

  task automatic feed_jobs();
    polar_desc_t desc;
    int          bank;
    int          map;
    bit          header_short;
    longint      load_end;
    load_end = 0;
    for (int j = 0; j < job_count; j++) begin
      while (desc_queue.size() >= DESC_DEPTH) @(posedge clk);
      desc          = '0;
      desc.tag      = TAG_W'(job_tag[j]);
      desc.err      = ERR_W'(job_err[j]);
      desc.a        = A_W'(job_a[j]);
      desc.k        = K_W'(job_k[j]);
      desc.n_log    = NLOG_W'(job_n_log[j]);
      desc.crc11    = 1'(job_crc11[j]);
      desc.pc       = 1'(job_pc[j]);
      desc.pc_wm    = 1'(job_pc_wm[j]);
      desc.mode     = rm_mode_e'(job_mode[j]);
      desc.list_log = LLOG_W'(job_list_log[j]);
      if (job_err[j] == 0) begin
        // A header claims the next bank at once. Its LLR beats wait until the
        // earlier job in that bank has left, unless tlast ends it at the header.
        bank             = bank_turn;
        bank_users[bank] = bank_users[bank] + 1;
        bank_turn        = 1 - bank_turn;
        header_short     = (job_load_err[j] == 5) && !fast && (chance(1) == 1);
        if (!header_short) begin
          while (bank_users[bank] > 1) @(posedge clk);
        end
        load_end = cycle + (header_short ? 3 : (fast ? 2 : 16 + chance(load_delay_max)));
        load_queue_bank.push_back(bank);
        load_queue_err.push_back(job_load_err[j]);
        load_queue_time.push_back(load_end);
        while (map_held[map_turn]) @(posedge clk);
        map           = map_turn;
        map_held[map] = 1'b1;
        map_turn      = (map_turn + 1) % MAPS;
        build_map(map, j);
        desc.bank = 1'(bank);
        desc.map  = MAP_W'(map);
      end
      if ((job_err[j] == 0) && (job_load_err[j] == 0)) started.push_back(j);
      order.push_back(j);
      desc_queue.push_back(desc);
      desc_time.push_back(cycle + (fast ? 0 : chance(construct_delay_max)));
      @(posedge clk);
      while (cycle < load_end) @(posedge clk);
    end
  endtask

  // loads end in job order, one report a cycle
  always @(posedge clk) begin
    load_valid <= 1'b0;
    if ((load_queue_time.size() != 0) && (load_queue_time[0] <= cycle)) begin
      load_valid <= 1'b1;
      load_bank  <= 1'(load_queue_bank.pop_front());
      load_err   <= ERR_W'(load_queue_err.pop_front());
      void'(load_queue_time.pop_front());
    end
  end

  // descriptor at the head of the construct queue
  always @(posedge clk) begin
    if (job_valid && job_ready) begin
      void'(desc_queue.pop_front());
      void'(desc_time.pop_front());
    end
  end

  always @(negedge clk) begin
    job_valid <= (desc_queue.size() != 0) && (desc_time[0] <= cycle);
    job_desc  <= (desc_queue.size() != 0) ? desc_queue[0] : '0;
  end

  always @(posedge clk) begin
    if (bank_free_valid) begin
      if (bank_users[bank_free_bank] == 0)
        fail($sformatf("bank %0d freed while free", bank_free_bank));
      bank_users[bank_free_bank] = bank_users[bank_free_bank] - 1;
    end
    if (map_free_valid) begin
      if (!map_held[map_free_index]) fail($sformatf("map %0d freed while free", map_free_index));
      map_held[map_free_index] = 1'b0;
    end
  end

  // ===========================================================================
  // Egress model: tokens and traceback buffers
  // ===========================================================================

  int     tokens_seen = 0;
  int     tbuf_queue      [$];
  longint tbuf_queue_time [$];
  int     decoding        [$];

  always @(posedge clk) begin
    token_ready <= fast || (chance(99) < ready_percent);
    if (token_valid && token_ready) begin
      int j;
      int err;
      if (tokens_seen >= order.size()) begin
        fail("token with no job");
      end else begin
        j   = order[tokens_seen];
        err = (job_err[j] != 0) ? job_err[j] : job_load_err[j];
        if ((int'(token.tag) != job_tag[j]) || (int'(token.err) != err)) begin
          fail($sformatf(
               "token tag %04h err %0d, job %0d has tag %04h err %0d",
               token.tag,
               token.err,
               j,
               job_tag[j],
               err
               ));
        end
        if ((err == 0) && ((int'(token.a) != job_a[j]) || (int'(token.k) != job_k[j])
                           || (int'(token.list_log) != job_list_log[j]))) begin
          fail($sformatf("token fields of job %0d", j));
        end
      end
      tokens_seen++;
    end
  end

  always @(posedge clk) begin
    tbuf_free_valid <= 1'b0;
    if ((tbuf_queue.size() != 0) && (tbuf_queue_time[0] <= cycle)) begin
      tbuf_free_valid <= 1'b1;
      tbuf_free_index <= TBUF_W'(tbuf_queue.pop_front());
      void'(tbuf_queue_time.pop_front());
    end
  end

  // ===========================================================================
  // Core model: operations and decode time
  // ===========================================================================

  int     jobs_done = 0;
  int     current = -1;
  int     op_index = 0;
  int     previous = -1;
  longint start_cycle = 0;
  int     back_to_back = 0;

  function automatic bit clean_between(input int first, input int last);
    for (int j = first + 1; j < last; j++) begin
      if (job_load_err[j] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (op_valid) begin
      if (current < 0) begin
        fail("operation with no job");
      end else if (op_index >= job_op_count[current]) begin
        fail($sformatf("job %0d: more than %0d operations", current, job_op_count[current]));
      end else if (op != expected_ops[job_op_first[current]+op_index]) begin
        fail($sformatf(
             "job %0d operation %0d: %p, expected %p",
             current,
             op_index,
             op,
             expected_ops[job_op_first[current]+op_index]
             ));
      end
      op_index++;
    end

    if (job_end) begin
      if (current < 0) begin
        fail("job end with no job");
      end else begin
        if (op_index != job_op_count[current]) begin
          fail($sformatf(
               "job %0d ended after %0d of %0d operations", current, op_index, job_op_count[current]
               ));
        end
        if (cycle - start_cycle != longint'(job_cycles[current])) begin
          fail($sformatf(
               "job %0d decoded in %0d cycles, the cost table gives %0d",
               current,
               cycle - start_cycle,
               job_cycles[current]
               ));
        end
        tbuf_queue.push_back(int'(decoding.pop_front()));
        tbuf_queue_time.push_back(cycle + 1 + (fast ? 0 : chance(tbuf_delay_max)));
        jobs_done++;
        previous = current;
        current  = -1;
      end
    end

    if (job_start) begin
      if (started.size() == 0) begin
        fail("job start with no job");
      end else begin
        current = started.pop_front();
        if ((int'(ctx.n_log) != job_n_log[current]) || (int'(ctx.k) != job_k[current])
            || (int'(ctx.list_log) != job_list_log[current]) || (int'(ctx.crc11) != job_crc11[current])) begin
          fail($sformatf("job %0d context %p", current, ctx));
        end
        // In the fast run the next job is ready before the decode ends, unless
        // a length-error job between them holds a bank
        if (fast && (previous >= 0) && clean_between(previous, current)) begin
          if (cycle - start_cycle != longint'(job_cycles[previous])) begin
            fail($sformatf(
                 "job %0d started %0d cycles after job %0d, which decodes in %0d",
                 current,
                 cycle - start_cycle,
                 previous,
                 job_cycles[previous]
                 ));
          end
          back_to_back++;
        end
        start_cycle = cycle;
        op_index    = 0;
        decoding.push_back(int'(ctx.tbuf));
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  int good_jobs;

  initial begin
    void'($value$plusargs("vectors=%s", vector_path));
    void'($value$plusargs("TEST=%s", test_name));
    fast = $test$plusargs("fast");
    void'($value$plusargs("ready=%d", ready_percent));
    read_vectors();
    good_jobs = 0;
    for (int j = 0; j < job_count; j++)
    good_jobs += ((job_err[j] == 0) && (job_load_err[j] == 0)) ? 1 : 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      feed_jobs();
    join_none

    while (((tokens_seen < job_count) || (jobs_done < good_jobs) || busy) && (cycle < Watchdog))
    @(posedge clk);
    repeat (8) @(posedge clk);

    if (cycle >= Watchdog)
      fail($sformatf("watchdog: %0d tokens, %0d jobs decoded", tokens_seen, jobs_done));
    if (dut.u_sched_checker.jobs_checked != good_jobs) begin
      fail($sformatf("checker saw %0d jobs of %0d", dut.u_sched_checker.jobs_checked, good_jobs));
    end
    if (fast && (back_to_back == 0)) fail("no job followed another without a gap");
    for (int b = 0; b < BANKS; b++)
    if (bank_users[b] != 0) fail($sformatf("bank %0d never freed", b));
    for (int m = 0; m < MAPS; m++) if (map_held[m]) fail($sformatf("map %0d never freed", m));

    $display("TB %0d jobs, %0d decoded, %0d back to back, %0d cycles", job_count, jobs_done,
             back_to_back, cycle);
    if (errors != 0) $fatal(1, "TEST %s FAIL: %0d errors", test_name, errors);
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule

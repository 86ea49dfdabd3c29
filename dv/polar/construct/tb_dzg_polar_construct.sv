// =============================================================================
// tb_dzg_polar_construct.sv : construct maps against the reference construction
// =============================================================================

module tb_dzg_polar_construct;
  import dzg_polar_pkg::*;

  localparam int MaxJobs = 1024;
  localparam int MaxReports = 10;
  localparam int ResetCycles = 4;
  localparam int Watchdog = 4000000;
  localparam int BuildSlack = 16;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      desc_valid = 1'b0;
  logic                      desc_ready;
  polar_desc_t               desc = '0;
  logic                      job_valid;
  logic                      job_ready = 1'b0;
  polar_desc_t               job;
  logic                      free_valid = 1'b0;
  logic        [  MAP_W-1:0] free_index = '0;
  logic        [  MAP_W-1:0] read_map = '0;
  logic        [ LEAF_W-1:0] read_leaf = '0;
  leaf_type_e                leaf_type;
  logic        [STAGE_W-1:0] read_stage = '0;
  logic        [ LEAF_W-1:0] read_node = '0;
  logic                      node_rate0;

  always #1 clk = !clk;

  dzg_polar_construct u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_construct_desc_valid  (desc_valid),
      .construct_ingress_desc_ready  (desc_ready),
      .ingress_construct_desc        (desc),
      .construct_sched_job_valid     (job_valid),
      .sched_construct_job_ready     (job_ready),
      .construct_sched_job           (job),
      .sched_construct_map_free_valid(free_valid),
      .sched_construct_map_free_index(free_index),
      .sched_construct_map_index     (read_map),
      .sched_construct_leaf          (read_leaf),
      .construct_sched_leaf_type     (leaf_type),
      .sched_construct_node_stage    (read_stage),
      .sched_construct_node_index    (read_node),
      .construct_sched_node_rate0    (node_rate0)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  polar_desc_t jobs      [MaxJobs];
  string       leaf_text [MaxJobs];
  string       rate0_text[MaxJobs] [NMAX_LOG];
  int          job_count;

  function automatic bit read_vectors(input string path);
    int    handle;
    int    fields[13];
    int    stage;
    string text;
    string word;

    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    job_count = 0;
    while (!$feof(
        handle
    )) begin
      if ($fgets(text, handle) == 0) break;
      if (text.len() < 2 || text[0] == "#") continue;
      if (text[0] == "J") begin
        if (job_count == MaxJobs) return 1'b0;
        if ($sscanf(
                text,
                "J %d %d %d %d %d %d %d %d %d %d %d %d %d",
                fields[0],
                fields[1],
                fields[2],
                fields[3],
                fields[4],
                fields[5],
                fields[6],
                fields[7],
                fields[8],
                fields[9],
                fields[10],
                fields[11],
                fields[12]
            ) != 13)
          return 1'b0;
        jobs[job_count].tag      = TAG_W'(fields[0]);
        jobs[job_count].err      = ERR_W'(fields[1]);
        jobs[job_count].a        = A_W'(fields[2]);
        jobs[job_count].e        = E_W'(fields[3]);
        jobs[job_count].k        = K_W'(fields[4]);
        jobs[job_count].n_log    = NLOG_W'(fields[5]);
        jobs[job_count].crc11    = fields[6][0];
        jobs[job_count].pc       = fields[7][0];
        jobs[job_count].pc_wm    = fields[8][0];
        jobs[job_count].mode     = rm_mode_e'(fields[9][1:0]);
        jobs[job_count].list_log = LLOG_W'(fields[10]);
        jobs[job_count].bank     = fields[11][0];
        jobs[job_count].map      = MAP_W'(fields[12]);
        leaf_text[job_count]     = "";
        job_count++;
      end else if (text[0] == "T" && job_count > 0) begin
        if ($sscanf(text, "T %s", word) != 1) return 1'b0;
        leaf_text[job_count-1] = word;
      end else if (text[0] == "R" && job_count > 0) begin
        if ($sscanf(text, "R %d %s", stage, word) != 2) return 1'b0;
        if (stage < 1 || stage >= NMAX_LOG) return 1'b0;
        rate0_text[job_count-1][stage] = word;
      end
    end
    $fclose(handle);

    // every good job needs its whole map
    for (int index = 0; index < job_count; index++) begin
      int size;
      if (jobs[index].err != ERR_NONE) continue;
      size = 1 << int'(jobs[index].n_log);
      if (int'(jobs[index].n_log) > NMAX_LOG || leaf_text[index].len() != size) return 1'b0;
      for (int s = 1; s < int'(jobs[index].n_log); s++) begin
        if (rate0_text[index][s].len() != (size >> s)) return 1'b0;
      end
    end
    return job_count > 0;
  endfunction

  // ===========================================================================
  // Checks and counters
  // ===========================================================================

  int cycle;
  int errors;
  int leaves_checked;
  int nodes_checked;
  int jobs_popped;
  int maps_read;
  int measured_max   [NMAX_LOG+1];
  int measured_jobs  [NMAX_LOG+1];
  int good_jobs      [NMAX_LOG+1];

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReports) $display("cycle %0d: %s", cycle, text);
  endtask

  // ===========================================================================
  // Ingress model, random gaps
  // ===========================================================================

  int in_next;
  int in_gap;
  int accept_cycle[MaxJobs];

  always @(negedge clk) begin
    if (rst_n && !desc_valid && in_next < job_count) begin
      if (in_gap > 0) begin
        in_gap--;
      end else begin
        desc_valid = 1'b1;
        desc       = jobs[in_next];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      accept_cycle[in_next] = cycle;
      in_next++;
      desc_valid = 1'b0;
      in_gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 12) : 0;
    end
  end

  // ===========================================================================
  // Sched model: job queue, in order
  // ===========================================================================

  int out_next;
  int alloc_expected;
  int last_pop_cycle = -10;
  int head_seen = -1;
  int ready_percent;
  int stall;
  int reader_queue         [      $];
  int map_of_job           [MaxJobs];

  always @(negedge clk) begin
    if (!rst_n) begin
      job_ready = 1'b0;
    end else begin
      // stalls, often while header-error jobs arrive, fill the queue
      if (stall > 0) stall--;
      else if ($urandom_range(0, 199) == 0) stall = $urandom_range(20, 80);
      else if (desc_valid && desc.err != ERR_NONE && $urandom_range(0, 7) == 0) begin
        stall = $urandom_range(20, 60);
      end
      job_ready = (stall == 0) && ($urandom_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && job_valid) begin
      int size;

      // first cycle seen at the head: built in this cycle unless a take just uncovered it
      if (head_seen != out_next && out_next < job_count && job.tag == jobs[out_next].tag) begin
        head_seen = out_next;
        if (jobs[out_next].err == ERR_NONE && last_pop_cycle < cycle - 1) begin
          size = 1 << int'(jobs[out_next].n_log);
          if (cycle - accept_cycle[out_next] > size / 4 + BuildSlack) begin
            report($sformatf(
                   "job %0d of N = %0d visible %0d cycles after its descriptor was taken",
                   out_next,
                   size,
                   cycle - accept_cycle[out_next]
                   ));
          end
          if (cycle - accept_cycle[out_next] > measured_max[jobs[out_next].n_log]) begin
            measured_max[jobs[out_next].n_log] = cycle - accept_cycle[out_next];
          end
          measured_jobs[jobs[out_next].n_log]++;
        end
      end

      if (job_ready) begin
        polar_desc_t expected;
        if (out_next >= job_count || out_next >= in_next) begin
          report($sformatf("job tag %04h given before its descriptor was taken", job.tag));
        end else begin
          expected = jobs[out_next];
          if (expected.err == ERR_NONE) begin
            expected.map   = MAP_W'(alloc_expected);
            alloc_expected = (alloc_expected + 1) % MAPS;
          end
          if (job !== expected) begin
            report($sformatf(
                   "job %0d: tag %04h err %0d map %0d, expected tag %04h err %0d map %0d",
                   out_next,
                   job.tag,
                   job.err,
                   job.map,
                   expected.tag,
                   expected.err,
                   expected.map
                   ));
          end
          if (expected.err == ERR_NONE) begin
            map_of_job[out_next] = int'(expected.map);
            reader_queue.push_back(out_next);
          end
        end
        out_next++;
        jobs_popped++;
        last_pop_cycle = cycle;
      end
    end
  end

  // ===========================================================================
  // Sched model: whole-map reads, then the free
  // ===========================================================================

  // Each map is read one leaf and one node a cycle, the nodes of stages 1 to
  // n - 1 in order. Later jobs are built meanwhile into the other buffers.
  int   reading = -1;
  int   read_position;
  int   read_node_stage;
  int   read_node_index;
  int   free_wait;
  logic read_pending = 1'b0;
  logic node_pending = 1'b0;
  int   pending_job;
  int   pending_leaf;
  int   pending_stage;
  int   pending_node;

  always @(negedge clk) begin
    free_valid   = 1'b0;
    read_pending = 1'b0;
    node_pending = 1'b0;
    if (rst_n) begin
      if (reading < 0 && reader_queue.size() > 0) begin
        reading         = reader_queue.pop_front();
        read_position   = 0;
        read_node_stage = 1;
        read_node_index = 0;
        free_wait       = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 40) : 0;
      end

      // other maps' addresses while idle
      read_map   = MAP_W'($urandom_range(0, MAPS - 1));
      read_leaf  = LEAF_W'($urandom);
      read_stage = STAGE_W'($urandom);
      read_node  = LEAF_W'($urandom);

      if (reading >= 0) begin
        int size;
        size     = 1 << int'(jobs[reading].n_log);
        read_map = MAP_W'(map_of_job[reading]);
        if (read_position < size) begin
          read_leaf    = LEAF_W'(read_position);
          read_pending = 1'b1;
          pending_job  = reading;
          pending_leaf = read_position;
          read_position++;
        end
        if (read_node_stage < int'(jobs[reading].n_log)) begin
          read_stage    = STAGE_W'(read_node_stage);
          read_node     = LEAF_W'(read_node_index);
          node_pending  = 1'b1;
          pending_job   = reading;
          pending_stage = read_node_stage;
          pending_node  = read_node_index;
          read_node_index++;
          if (read_node_index == (size >> read_node_stage)) begin
            read_node_stage++;
            read_node_index = 0;
          end
        end
        if (!read_pending && !node_pending) begin
          if (free_wait > 0) begin
            free_wait--;
          end else begin
            free_valid = 1'b1;
            free_index = MAP_W'(map_of_job[reading]);
            maps_read++;
            reading = -1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && read_pending) begin
      int expected;
      expected = leaf_text[pending_job][pending_leaf] - "0";
      leaves_checked++;
      if (int'(leaf_type) != expected) begin
        report($sformatf(
               "job %0d (A %0d E %0d N %0d): leaf %0d type %0d, expected %0d",
               pending_job,
               jobs[pending_job].a,
               jobs[pending_job].e,
               1 << int'(jobs[pending_job].n_log),
               pending_leaf,
               leaf_type,
               expected
               ));
      end
    end
    if (rst_n && node_pending) begin
      logic expected;
      expected = rate0_text[pending_job][pending_stage][pending_node] == "1";
      nodes_checked++;
      if (node_rate0 !== expected) begin
        report($sformatf(
               "job %0d (A %0d E %0d N %0d): node (%0d, %0d) rate-0 %b, expected %b",
               pending_job,
               jobs[pending_job].a,
               jobs[pending_job].e,
               1 << int'(jobs[pending_job].n_log),
               pending_stage,
               pending_node,
               node_rate0,
               expected
               ));
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  always @(posedge clk) cycle++;

  // the waits the run must reach
  int queue_full_cycles;
  int map_wait_cycles;

  always @(posedge clk) begin
    if (rst_n && desc_valid && !desc_ready) begin
      if (u_dut.jobq_count_q == JOBQ_DEPTH) queue_full_cycles++;
      else if (desc.err == ERR_NONE && !u_dut.busy_q) map_wait_cycles++;
    end
  end

  initial begin
    string name;
    string path;
    string reason;
    int    good;

    if (!$value$plusargs("TEST=%s", name)) name = "polar_construct";
    if (!$value$plusargs("vectors=%s", path) || !read_vectors(path)) begin
      $error("TEST %s FAIL: vector file missing or malformed (+vectors=%s)", name, path);
      $finish;
    end

    good = 0;
    for (int index = 0; index < job_count; index++) begin
      if (jobs[index].err == ERR_NONE) begin
        good_jobs[jobs[index].n_log]++;
        good++;
      end
    end
    for (int n = 0; n <= NMAX_LOG; n++) measured_max[n] = -1;

    ready_percent = 90;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // the second half runs with a slow queue reader
    fork
      begin
        wait (out_next >= job_count / 2);
        ready_percent = 40;
      end
    join_none

    fork
      wait (out_next == job_count && reading < 0 && reader_queue.size() == 0 && maps_read == good);
      repeat (Watchdog) @(posedge clk);
    join_any
    repeat (4) @(posedge clk);

    reason = "";
    if (out_next != job_count || maps_read != good) begin
      reason = $sformatf("stopped after %0d of %0d jobs and %0d of %0d maps", out_next, job_count,
                         maps_read, good);
    end

    // cycles from the take to the job being visible, as the checker and the
    // sched model measured them
    for (int n = N_MIN_LOG; n <= NMAX_LOG; n++) begin
      int built;
      if (good_jobs[n] == 0) continue;
      built = u_dut.u_construct_checker.build_cycles_max[n];
      $display(
          "N = %4d: %3d jobs, visible %0d cycles after the take (checker), %0d (%0d measured), bound %0d",
          1 << n, good_jobs[n], built, measured_max[n], measured_jobs[n],
          (1 << n) / 4 + BuildSlack);
      if (built < 0 || measured_jobs[n] == 0) begin
        report($sformatf("no construction time measured at N = %0d", 1 << n));
      end
    end
    if (u_dut.u_construct_checker.jobs_built != good) begin
      report($sformatf(
             "checker saw %0d constructions of %0d", u_dut.u_construct_checker.jobs_built, good));
    end
    $display("%0d jobs (%0d built), %0d leaves and %0d nodes compared", job_count, good,
             leaves_checked, nodes_checked);
    $display("descriptor held %0d cycles by a full queue and %0d waiting for a map",
             queue_full_cycles, map_wait_cycles);
    if (queue_full_cycles == 0 || map_wait_cycles == 0) begin
      report("the run never held a descriptor for a full queue or a busy map");
    end
    if (reason == "" && errors > 0) reason = $sformatf("%0d mismatches", errors);

    if (reason == "") begin
      $display("TEST %s PASS", name);
    end else begin
      $error("TEST %s FAIL: %s", name, reason);
    end
    $finish;
  end

endmodule

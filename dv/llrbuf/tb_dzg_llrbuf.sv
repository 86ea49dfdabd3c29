// =============================================================================
// tb_dzg_llrbuf.sv : unit testbench of the LLR buffer delivery
// =============================================================================

// Testbench-only code, kept out of the RTL lint
// verilator lint_off DECLFILENAME
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// verilator lint_off WIDTHEXPAND
// verilator lint_off SYNCASYNCNET
// verilator lint_off MULTIDRIVEN
module tb;

  import dzg_pkg::*;

  localparam int ERROR_LIMIT = 20;
  localparam int LANE_WORDS = ROWS / WORD_ROWS;
  localparam int HALVES_PER_JOB = 4;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    // a falling edge, so that every asynchronous reset takes effect
    #1ps rst_n = 1'b0;
  end

  always #1302ps clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                           free;
  logic                                           free_half;
  logic                                           claim;
  logic                                           wr_valid;
  logic                                           wr_half;
  logic    [    LANE_W-1:0]                       wr_lane;
  logic    [LLR_ADDR_W-1:0]                       wr_addr;
  logic    [LLR_WORD_W-1:0]                       wr_data;
  logic                                           tail_valid;
  logic                                           tail_half;
  logic    [     TAILS-1:0][LLR_W-1:0]            tails;
  logic                                           release_valid;
  logic                                           release_half;
  logic                                           hi_pre;
  hi_cfg_t                                        hi_cfg;
  step_t                                          step;
  logic    [        NW-1:0][LLR_W-1:0]            siso_sys;
  logic    [        NW-1:0][LLR_W-1:0]            siso_par;
  logic    [           1:0][TAILS-1:0][LLR_W-1:0] tail_tails;

  dzg_llrbuf u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .llrbuf_ingress_free        (free),
      .llrbuf_ingress_half        (free_half),
      .ingress_llrbuf_claim       (claim),
      .ingress_llrbuf_wr_valid    (wr_valid),
      .ingress_llrbuf_wr_half     (wr_half),
      .ingress_llrbuf_wr_lane     (wr_lane),
      .ingress_llrbuf_wr_addr     (wr_addr),
      .ingress_llrbuf_wr_data     (wr_data),
      .ingress_llrbuf_tail_valid  (tail_valid),
      .ingress_llrbuf_tail_half   (tail_half),
      .ingress_llrbuf_tails       (tails),
      .iterctl_llrbuf_release     (release_valid),
      .iterctl_llrbuf_release_half(release_half),
      .iterctl_all_hi_pre         (hi_pre),
      .iterctl_all_hi_cfg         (hi_cfg),
      .sched_all_step             (step),
      .llrbuf_siso_sys            (siso_sys),
      .llrbuf_siso_par            (siso_par),
      .llrbuf_tail_tails          (tail_tails)
  );

  // ===========================================================================
  // Error reporting
  // ===========================================================================

  int errors = 0;
  string test_name;
  int values_checked = 0;
  int steps_checked = 0;
  int seg0_steps_checked = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST llrbuf FAIL: error limit reached");
      $finish;
    end
  endfunction

  function automatic int llr_value(input logic [LLR_W-1:0] bits);
    return int'($signed(bits));
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================

  class job_c;
    int    id;
    int    k;
    int    n;
    int    w;
    int    half;
    geom_t geom;
    int    llr[STREAMS][];
    int    tail[TAILS];

    function new(input int id_value, input int k_value);
      id   = id_value;
      k    = k_value;
      geom = geom_of_k(K_W'(k));
      n    = 1 << geom.n_log2;
      w    = int'(geom.w);
      for (int s = 0; s < STREAMS; s++) begin
        llr[s] = new[k];
        for (int i = 0; i < k; i++) llr[s][i] = $urandom_range(2 * LLR_MAX) - LLR_MAX;
      end
      foreach (tail[t]) tail[t] = $urandom_range(2 * LLR_MAX) - LLR_MAX;
    endfunction
  endclass

  job_c jobs[$];
  job_c loaded[$];
  int job_list[$];

  // ===========================================================================
  // Loader: claim, words in random order, tails
  // ===========================================================================

  task automatic load_job(input job_c job);
    logic [WORD_ROWS-1:0][LLR_W-1:0] words[int];
    int                              keys [$];

    // Words from the interface mapping, with junk in rows past a bank's end
    for (int s = 0; s < STREAMS; s++) begin
      for (int k = 0; k < job.k; k++) begin
        int bank;
        int r;
        int key;
        bank = k / job.w;
        r    = k % job.w;
        key  = ((r / ROWS) * job.n + bank) * LLR_WORDS + s * LANE_WORDS + (r % ROWS) / 16;
        if (!words.exists(key)) begin
          words[key] = '0;
          for (int m = 0; m < WORD_ROWS; m++) words[key][m] = LLR_W'($urandom());
        end
        words[key][r%16] = LLR_W'(job.llr[s][k]);
      end
    end
    foreach (words[key]) keys.push_back(key);
    keys.shuffle();

    do @(negedge clk); while (!free);
    claim    = 1'b1;
    job.half = int'(free_half);
    @(negedge clk);
    claim = 1'b0;

    foreach (keys[i]) begin
      while ($urandom_range(3) == 0) @(negedge clk);
      wr_valid = 1'b1;
      wr_half  = 1'(job.half);
      wr_lane  = LANE_W'(keys[i] / LLR_WORDS);
      wr_addr  = LLR_ADDR_W'(keys[i] % LLR_WORDS);
      wr_data  = words[keys[i]];
      @(negedge clk);
      wr_valid = 1'b0;
    end
    tail_valid = 1'b1;
    tail_half  = 1'(job.half);
    foreach (job.tail[t]) tails[t] = LLR_W'(job.tail[t]);
    @(negedge clk);
    tail_valid = 1'b0;
    @(negedge clk);
    for (int t = 0; t < TAILS; t++) begin
      if (tail_tails[job.half][t] !== LLR_W'(job.tail[t]))
        fail($sformatf("job %0d tail %0d", job.id, t));
    end
    loaded.push_back(job);
  endtask

  // ===========================================================================
  // Decoder side: announcements and the step control stream
  // ===========================================================================

  typedef struct {
    step_t step;
    int    job;
    bit    code;
    bit    first;
    int    seg;
    int    slot;
  } step_record_t;

  step_record_t step_now;
  step_record_t in_flight[$];

  // Sub-block position of stream step t: segment 0 from S0 - 1 down to 0,
  // segment 1 from S0 up to W - 1
  function automatic int stream_position(input int s0, input int seg, input int t);
    return (seg == 0) ? s0 - 1 - t : s0 + t;
  endfunction

  // Windows from the middle, the short one first
  function automatic step_t make_step(input int s0, input int s1, input int seg, input int t,
                                      input bit code);
    step_t result;
    int    s;
    int    first_len;
    int    window;
    int    in_window;
    int    entry;
    s                = (seg == 0) ? s0 : s1;
    first_len        = s - WIN_LEN * ((s + WIN_LEN - 1) / WIN_LEN - 1);
    window           = (t < first_len) ? 0 : 1 + (t - first_len) / WIN_LEN;
    in_window        = (t < first_len) ? t : (t - first_len) % WIN_LEN;
    result           = '0;
    result.valid     = 1'b1;
    result.seg       = 1'(seg);
    result.seg_first = (t == 0);
    result.seg_last  = (t == s - 1);
    result.win_first = (in_window == 0);
    result.win_last  = (t < first_len) ? (t == first_len - 1) : (in_window == WIN_LEN - 1);
    result.step      = K_W'(stream_position(s0, seg, t));
    result.nii_valid = result.win_first && (window > 0);
    if (result.nii_valid) begin
      entry           = window - 1 + ((seg == 0) ? 0 : (s0 + WIN_LEN - 1) / WIN_LEN - 1);
      result.nii_fold = FOLD_W'(entry / NII_ENTRIES);
      result.nii_row  = NII_ROW_W'(entry % NII_ENTRIES + (code ? NII_ENTRIES : 0));
    end
    return result;
  endfunction

  task automatic run_half(input job_c job, input bit code, input bit first);
    int s0;
    int s1;
    s0                   = int'(job.geom.s0);
    s1                   = int'(job.geom.s1);

    hi_pre               = 1'b1;
    hi_cfg               = '0;
    hi_cfg.code          = code;
    hi_cfg.first_of_job  = first;
    hi_cfg.first_of_code = (first || !code);
    hi_cfg.alg           = alg_e'($urandom_range(1));
    hi_cfg.llr_half      = 1'(job.half);
    hi_cfg.hb_half       = 1'($urandom_range(1));
    hi_cfg.geom          = job.geom;
    @(negedge clk);
    hi_pre = 1'b0;
    repeat (PRE_LEAD - 1) @(negedge clk);

    // Slot q: segment 0 stream step q, then segment 1 stream step q - (S0 - S1)
    for (int q = 0; q < s0; q++) begin
      for (int seg = 0; seg < 2; seg++) begin
        int t;
        t              = (seg == 0) ? q : q - (s0 - s1);
        step_now.job   = job.id;
        step_now.code  = code;
        step_now.first = first;
        step_now.seg   = seg;
        step_now.slot  = q;
        step_now.step  = (t >= 0) ? make_step(s0, s1, seg, t, code) : '0;
        step           = step_now.step;
        @(negedge clk);
      end
    end
    step          = '0;
    step_now.step = '0;
  endtask

  task automatic decode_job(input job_c job);
    for (int h = 0; h < HALVES_PER_JOB; h++) begin
      run_half(job, 1'(h % 2), h == 0);
      // next announcement as early as the timing contract allows, or a little later
      repeat (46 - PRE_LEAD + (($urandom_range(1) == 0) ? 0 : $urandom_range(8))) @(negedge clk);
    end
    release_valid = 1'b1;
    release_half  = 1'(job.half);
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  // ===========================================================================
  // Delivery check
  // ===========================================================================

  function automatic job_c find_job(input int id);
    foreach (jobs[i]) if (jobs[i].id == id) return jobs[i];
    return null;
  endfunction

  function automatic void check_value(input job_c job, input string what, input int worker,
                                      input int position, input logic [LLR_W-1:0] got,
                                      input int expected);
    string where;
    values_checked++;
    if (got !== LLR_W'(expected)) begin
      where = $sformatf("job %0d K %0d worker %0d position %0d", job.id, job.k, worker, position);
      fail($sformatf("%s: %s %0d, expected %0d", where, what, llr_value(got), expected));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight.delete();
    end else begin
      in_flight.push_back(step_now);
      if (in_flight.size() > IN_LAT) begin
        step_record_t record;
        record = in_flight.pop_front();
        if (record.step.valid) begin
          job_c job;
          int   r;
          job = find_job(record.job);
          r = stream_position(
            int'(job.geom.s0),
            record.seg,
            record.slot - ((record.seg == 0) ? 0 : int'(job.geom.s0 - job.geom.s1))
          );
          steps_checked++;
          if (record.seg == 0) seg0_steps_checked++;
          for (int i = 0; i < job.n; i++) begin
            int k;
            k = i * job.w + r;
            if (!record.code) begin
              check_value(job, "D1 par", i, r, siso_par[i], job.llr[1][k]);
              if (record.first) check_value(job, "D1 sys", i, r, siso_sys[i], job.llr[0][k]);
            end else begin
              check_value(job, "D2 par", i, r, siso_par[i], job.llr[2][k]);
            end
          end
        end
      end
    end
  end

  // Ingress writes into one half while the other is read, in the same lane and cycle
  int shared_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NW; lane++) begin
        for (int h = 0; h < 2; h++) begin
          if (u_dut.ram_rd_en[h][lane] && u_dut.ram_wr_en[1-h][lane]) shared_cycles++;
        end
      end
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  initial begin
    int seed;
    int jobs_done;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    claim = 1'b0;
    wr_valid = 1'b0;
    wr_half = 1'b0;
    wr_lane = '0;
    wr_addr = '0;
    wr_data = '0;
    tail_valid = 1'b0;
    tail_half = 1'b0;
    tails = '0;
    release_valid = 1'b0;
    release_half = 1'b0;
    hi_pre = 1'b0;
    hi_cfg = '0;
    step = '0;
    step_now.step = '0;

    // W of 32, 33, 40, 192 and 767, S0 mod 16 of 0, 1, 15 and others, folds
    // at N = 8 and 16, tiny N
    job_list = '{
        40,
        1024,
        264,
        6144,
        6136,
        256,
        1536,
        320,
        1088,
        64,
        6128,
        248,
        496,
        6112,
        4088,
        4080,
        1048,
        6120
    };
    repeat (4) job_list.push_back(8 * $urandom_range(K_MAX / 8, K_MIN / 8));
    // +all_k runs every legal K instead, outside the regular list
    if ($test$plusargs("all_k")) begin
      job_list.delete();
      for (int k = K_MIN; k <= K_MAX; k += 8) job_list.push_back(k);
    end
    foreach (job_list[i]) begin
      job_c job;
      job = new(i, job_list[i]);
      jobs.push_back(job);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    jobs_done = 0;
    fork
      foreach (jobs[i]) load_job(jobs[i]);
      begin
        while (jobs_done < jobs.size()) begin
          job_c job;
          while (loaded.size() == 0) @(negedge clk);
          job = loaded.pop_front();
          decode_job(job);
          $display("job %0d K %0d N %0d W %0d S0 %0d done", job.id, job.k, job.n, job.w,
                   job.geom.s0);
          jobs_done++;
        end
      end
    join

    repeat (20) @(negedge clk);
    $display("llrbuf NW %0d: %0d jobs, %0d steps (%0d of segment 0) and %0d values compared", NW,
             jobs.size(), steps_checked, seg0_steps_checked, values_checked);
    $display("llrbuf NW %0d: %0d lane cycles with a read and an ingress write, %0d errors", NW,
             shared_cycles, errors);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "llrbuf";
    if (errors != 0) $error("TEST %0s FAIL: %0d errors", test_name, errors);
    else if (steps_checked == 0 || seg0_steps_checked == 0)
      $error("TEST %0s FAIL: nothing was checked", test_name);
    else if (shared_cycles == 0) $error("TEST %0s FAIL: no read met an ingress write", test_name);
    else $display("TEST %0s PASS", test_name);
    $finish;
  end

  initial begin
    #($test$plusargs("all_k") ? 5s : 50ms);
    $error("global timeout");
    $finish;
  end

endmodule

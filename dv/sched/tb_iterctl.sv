// =============================================================================
// tb_iterctl.sv : job sequencing, early stop and throughput
// =============================================================================

module tb;
  import dzg_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                desc_valid = 1'b0;
  logic                desc_ready;
  desc_t               desc = '0;
  logic                release_pulse;
  logic                release_half;
  logic                qpp_setup;
  logic    [QPP_W-1:0] qpp_f1;
  logic    [QPP_W-1:0] qpp_f2;
  logic    [  K_W-1:0] qpp_k;
  geom_t               qpp_geom;
  logic                qpp_ready;
  logic                tail_start;
  logic                tail_half;
  logic                tail_ready = 1'b1;
  logic                hi_pre;
  hi_cfg_t             hi_cfg;
  step_t               step;
  wstep_t              wstep;
  logic    [   NW-1:0] hard_valid = '0;
  logic    [   NW-1:0] agree = '0;
  logic                hb_free;
  logic                hb_half;
  logic                hb_claim;
  logic                done;
  done_t               done_job;
  logic                busy;
  lanes_t              rd;
  lanes_t              wr;
  logic                crc_setup;
  logic    [CRC_W-1:0] crc_poly;
  geom_t               crc_geom;
  logic                crc_check;
  logic                crc_verdict;
  logic                crc_pass;
  logic                hb_wr_half;
  logic                hb_wr_d2;
  logic                hb_drop;
  logic                hb_drop_half;
  string               test_name;

  always #1 clk = !clk;

  dzg_iterctl dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_iterctl_desc_valid (desc_valid),
      .iterctl_ingress_desc_ready (desc_ready),
      .ingress_iterctl_desc       (desc),
      .iterctl_llrbuf_release     (release_pulse),
      .iterctl_llrbuf_release_half(release_half),
      .iterctl_qpp_setup          (qpp_setup),
      .iterctl_qpp_f1             (qpp_f1),
      .iterctl_qpp_f2             (qpp_f2),
      .iterctl_qpp_k              (qpp_k),
      .iterctl_qpp_geom           (qpp_geom),
      .qpp_iterctl_ready          (qpp_ready),
      .iterctl_tail_start         (tail_start),
      .iterctl_tail_half          (tail_half),
      .tail_iterctl_ready         (tail_ready),
      .iterctl_all_hi_pre         (hi_pre),
      .iterctl_all_hi_cfg         (hi_cfg),
      .sched_all_step             (step),
      .sched_qpp_wstep            (wstep),
      .siso_iterctl_hard_valid    (hard_valid),
      .siso_iterctl_agree         (agree),
      .iterctl_crc_setup          (crc_setup),
      .iterctl_crc_poly           (crc_poly),
      .iterctl_crc_geom           (crc_geom),
      .iterctl_crc_check          (crc_check),
      .crc_iterctl_verdict        (crc_verdict),
      .crc_iterctl_pass           (crc_pass),
      .iterctl_hbdelay_wr_half    (hb_wr_half),
      .iterctl_hbdelay_wr_d2      (hb_wr_d2),
      .iterctl_hbdelay_drop       (hb_drop),
      .iterctl_hbdelay_drop_half  (hb_drop_half),
      .egress_iterctl_hb_free     (hb_free),
      .egress_iterctl_hb_half     (hb_half),
      .iterctl_egress_hb_claim    (hb_claim),
      .iterctl_egress_done        (done),
      .iterctl_egress_job         (done_job),
      .iterctl_regs_busy          (busy)
  );

  dzg_qpp u_qpp (
      .clk               (clk),
      .rst_n             (rst_n),
      .iterctl_qpp_setup (qpp_setup),
      .iterctl_qpp_f1    (qpp_f1),
      .iterctl_qpp_f2    (qpp_f2),
      .iterctl_qpp_k     (qpp_k),
      .iterctl_qpp_geom  (qpp_geom),
      .qpp_iterctl_ready (qpp_ready),
      .iterctl_all_hi_pre(hi_pre),
      .iterctl_all_hi_cfg(hi_cfg),
      .sched_all_step    (step),
      .sched_qpp_wstep   (wstep),
      .qpp_all_rd        (rd),
      .qpp_xbar_wr       (wr)
  );

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Tail model: ready a few cycles after each start
  // ===========================================================================

  int tail_count = 0;

  always @(posedge clk) begin
    if (rst_n && tail_start) begin
      tail_ready <= 1'b0;
      tail_count <= 4;
    end else if (tail_count > 1) begin
      tail_count <= tail_count - 1;
    end else if (tail_count == 1) begin
      tail_ready <= 1'b1;
      tail_count <= 0;
    end
  end

  // ===========================================================================
  // Egress model: two hard-bit halves, freed some time after each done
  // ===========================================================================

  bit [1:0] hb_busy = '0;
  int       hb_free_at   [2] = '{0, 0};

  assign hb_free = !hb_busy[0] || !hb_busy[1];
  assign hb_half = hb_busy[0];

  always @(posedge clk) begin
    if (rst_n && hb_claim) hb_busy[hb_half] <= 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (hb_busy[h] && hb_free_at[h] != 0 && cycle >= hb_free_at[h]) begin
        hb_busy[h]    <= 1'b0;
        hb_free_at[h] <= 0;
      end
    end
    // a rejected job holds a half too, until its status beat leaves
    if (rst_n && done) begin
      if (!hb_busy[done_job.hb_half] && !(hb_claim && hb_half == done_job.hb_half)) begin
        $error("done names hard-bit half %0d, which is not claimed", done_job.hb_half);
        errors++;
      end
      hb_free_at[done_job.hb_half] <= cycle + 20 + $urandom_range(0, 300);
    end
  end

  // ===========================================================================
  // Worker model: hard decisions at worker output time, agreement by plan
  // ===========================================================================

  int     hi_seen = 0;
  int     agree_from = 0;
  int     job_workers = 1;
  int     odd_step = 0;
  int     odd_worker = 0;
  wstep_t wstep_d1;

  always @(posedge clk) begin
    if (hi_pre && hi_cfg.first_of_job) begin
      hi_seen     <= 0;
      job_workers <= 1 << hi_cfg.geom.n_log2;
    end
    if (step.valid && step.seg_first && !step.seg) begin
      hi_seen    <= hi_seen + 1;
      odd_step   <= $urandom_range(0, int'(hi_cfg.geom.w) - 1);
      odd_worker <= $urandom_range(0, job_workers - 1);
    end
    wstep_d1 <= wstep;
    for (int i = 0; i < NW; i++) begin
      hard_valid[i] <= wstep_d1.valid && (i < job_workers);
      // one disagreeing position until the planned half-iteration
      agree[i] <= (hi_seen >= agree_from) || (i != odd_worker) || (int'(wstep_d1.step) != odd_step);
    end
  end

  // ===========================================================================
  // CRC model: a verdict workers + 4 cycles after each checked D1, passing
  // from the planned D1 on
  // ===========================================================================

  int crc_from = 99;
  int crc_due = -1;
  bit crc_due_pass = 0;
  int crc_stops = 0;
  bit drop_seen[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && dut.sched_last_out && crc_check) begin
      crc_due      <= cycle + job_workers + 4;
      crc_due_pass <= hi_seen >= crc_from;
    end
    if (crc_setup) crc_due <= -1;
    if (rst_n && hb_drop) drop_seen[hb_drop_half] <= 1'b1;
  end

  assign crc_verdict = rst_n && (cycle == crc_due);
  assign crc_pass    = crc_verdict && crc_due_pass;

  // ===========================================================================
  // Expected jobs and monitor
  // ===========================================================================

  typedef struct {
    desc_t desc;
    int    halves;
    int    agree_from;
    int    crc_from;
    bit    crc_stop;
  } job_t;

  job_t expect_q[$];
  job_t plan_q[$];
  int jobs_done = 0;
  int hi_pres = 0;
  int last_pre = 0;
  int last_next = 0;
  int job_first_pre = 0;
  int gap_max = 0;
  int period_max = 0;
  int agree_stops = 0;

  function automatic int next_c0_of(input int s0);
    return 2 * s0 + 2 * (WIN_LEN - 1) + 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT - QPP_RD_LAT + 1;
  endfunction

  // The done of a job leaves after the hard-bit delay, when the next job may
  // have started, so the count is taken when the job's last write lands
  int hi_seen_q[$];

  always @(posedge clk) begin
    if (rst_n && dut.job_done) hi_seen_q.push_back(hi_seen);
  end

  always @(posedge clk) begin
    if (rst_n && hi_pre) begin
      hi_pres++;
      if (hi_cfg.first_of_job) begin
        if (job_first_pre != 0) begin
          if (cycle - (last_pre + last_next) > gap_max) gap_max = cycle - (last_pre + last_next);
          if (cycle - job_first_pre > period_max) period_max = cycle - job_first_pre;
        end
        job_first_pre = cycle;
        agree_from    = plan_q[0].agree_from;
        crc_from      = plan_q[0].crc_from;
        void'(plan_q.pop_front());
      end else if (cycle - last_pre != last_next) begin
        $error("half-iteration announced %0d cycles after the previous one, expected %0d",
               cycle - last_pre, last_next);
        errors++;
      end
      last_pre  = cycle;
      last_next = next_c0_of(int'(hi_cfg.geom.s0));
    end
    if (rst_n && done) begin
      job_t e;
      if (expect_q.size() == 0) begin
        $error("unexpected done, tag %0h", done_job.tag);
        errors++;
      end else begin
        int started;
        e = expect_q.pop_front();
        started = -1;
        if (e.desc.err == ERR_NONE && hi_seen_q.size() != 0) started = hi_seen_q.pop_front();
        if (done_job.tag != e.desc.tag || done_job.k != e.desc.k || done_job.fill != e.desc.fill
            || int'(done_job.halves) != e.halves || done_job.crc_sel != e.desc.crc_sel
            || done_job.crc_poly != e.desc.crc_poly || done_job.err != e.desc.err
            || release_half != e.desc.llr_half || !release_pulse) begin
          $error("done tag %0h halves %0d err %0d, expected tag %0h halves %0d err %0d",
                 done_job.tag, done_job.halves, done_job.err, e.desc.tag, e.halves, e.desc.err);
          errors++;
        end
        // the D2 after a passing D1 still runs, unless the agreement cancelled it
        if (e.desc.err == ERR_NONE && started != e.halves
            && !(e.crc_stop && started == e.halves + 1)) begin
          $error("tag %0h: %0d half-iterations started, %0d reported", e.desc.tag, started,
                 e.halves);
          errors++;
        end
        if (e.crc_stop && started == e.halves + 1) begin
          if (!drop_seen[done_job.hb_half]) begin
            $error("tag %0h: CRC stop without a drop of its D2 hard bits", e.desc.tag);
            errors++;
          end
        end
        drop_seen[done_job.hb_half] = 1'b0;
        if (e.crc_stop) crc_stops++;
        else if (e.desc.err == ERR_NONE && e.halves < 2 * int'(e.desc.max_iter)) agree_stops++;
        jobs_done++;
      end
    end
  end

  // ===========================================================================
  // Watchdog: a done at least every 20,000 cycles while jobs are expected
  // ===========================================================================

  int since_done = 0;

  always @(posedge clk) begin
    if (done || expect_q.size() == 0) since_done <= 0;
    else since_done <= since_done + 1;
    if (since_done == 20000) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "no done for 20000 cycles: state %0d, done pending %0d, halves busy %b, next %0d",
             dut.state, dut.done_pending, hb_busy, dut.next_valid);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int legal_k[] = '{40, 64, 136, 248, 512, 1024, 2048, 6128, 6136, 6144};

  task automatic send(input desc_t d, input int agree_at, input int crc_at = 99);
    job_t j;
    int   last;
    last         = 2 * int'(d.max_iter);
    j.desc       = d;
    j.agree_from = agree_at;
    j.crc_from   = d.stop_mode[0] ? crc_at : 99;
    j.crc_stop   = 1'b0;
    if (d.err != ERR_NONE) begin
      j.halves = 0;
    end else begin
      j.halves = last;
      if (d.stop_mode[1] && agree_at < j.halves) j.halves = agree_at;
      // the first D1 at or after crc_at passes
      if (d.stop_mode[0] && crc_at < last && (crc_at | 1) < j.halves) begin
        j.halves   = crc_at | 1;
        j.crc_stop = 1'b1;
      end
    end
    expect_q.push_back(j);
    if (d.err == ERR_NONE) plan_q.push_back(j);
    // drive and sample at the falling edge, clear of the rising-edge updates
    @(negedge clk);
    desc_valid = 1'b1;
    desc       = d;
    forever begin
      bit accepted;
      accepted = desc_ready;
      @(negedge clk);
      if (accepted) break;
    end
    desc_valid = 1'b0;
  endtask

  // f2 divisible by every prime factor of K makes j + f2 j^2 a permutation
  function automatic int radical(input int k);
    int r = 1;
    for (int p = 2; p <= k; p++) begin
      if (k % p == 0) begin
        r *= p;
        while (k % p == 0) k /= p;
      end
    end
    return r;
  endfunction

  function automatic desc_t random_desc(input int n);
    desc_t d;
    d           = '0;
    d.tag       = TAG_W'(16'h1000 + n);
    d.k         = K_FIELD_W'(legal_k[$urandom_range(0, legal_k.size()-1)]);
    d.fill      = FILL_W'($urandom_range(0, 31));
    d.f1        = QPP_W'(1);
    d.f2        = QPP_W'(radical(int'(d.k)));
    d.max_iter  = ITER_W'($urandom_range(1, 4));
    d.alg       = alg_e'($urandom_range(0, 1));
    d.crc_sel   = crc_sel_e'($urandom_range(0, 2));
    d.stop_mode = stop_mode_e'($urandom_range(0, 3));
    d.crc_poly  = CRC_W'($urandom);
    d.err       = ($urandom_range(0, 5) == 0) ? err_e'($urandom_range(1, 11)) : ERR_NONE;
    d.llr_half  = n[0];
    return d;
  endfunction

  initial begin
    int jobs;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "iterctl";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // random jobs, some rejected, some stopped by agreement
    for (int n = 0; n < jobs; n++) begin
      repeat ($urandom_range(0, 50)) @(posedge clk);
      send(random_desc(n), $urandom_range(2, 9), $urandom_range(1, 9));
    end
    while (expect_q.size() != 0) @(posedge clk);

    // throughput: K = 6144, six iterations, back to back
    gap_max    = 0;
    period_max = 0;
    job_first_pre = 0;
    for (int n = 0; n < 4; n++) begin
      desc_t d;
      d           = random_desc(100 + n);
      d.k         = K_FIELD_W'(6144);
      d.f2        = QPP_W'(radical(6144));
      d.max_iter  = ITER_W'(6);
      d.stop_mode = STOP_OFF;
      d.err       = ERR_NONE;
      send(d, 99);
    end
    while (expect_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);

    $display("tb_iterctl: %0d jobs done, %0d agreement stops, %0d CRC stops, %0d announcements",
             jobs_done, agree_stops, crc_stops, hi_pres);
    $display("tb_iterctl: K = 6144 at 6 iterations, job period %0d cycles, gap %0d cycles",
             period_max, gap_max);
    if (gap_max == 0 || gap_max >= 240 || (NW == 32 && period_max >= 3100)) begin
      $error("job period %0d cycles, gap %0d cycles", period_max, gap_max);
      errors++;
    end
    if (jobs_done != jobs + 4 || agree_stops == 0 || crc_stops == 0) begin
      $error("%0d jobs done, %0d agreement stops", jobs_done, agree_stops);
      errors++;
    end
    if (errors != 0) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

  final begin
    if (!u_qpp.u_qpp_checker.last_complete()) $error("last half-iteration incomplete");
  end

endmodule

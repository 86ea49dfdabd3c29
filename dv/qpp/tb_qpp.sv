// =============================================================================
// tb_qpp.sv : QPP read and write lanes against the permutation
// =============================================================================

module tb;
  import dzg_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                pre = 1'b0;
  hi_cfg_t             cfg = '0;
  logic                setup = 1'b0;
  logic    [QPP_W-1:0] f1 = '0;
  logic    [QPP_W-1:0] f2 = '0;
  logic    [  K_W-1:0] k = '0;
  geom_t               geom = '0;
  logic                ready;
  logic                pre_ok;
  logic                launch;
  logic                last_out;
  logic                landed;
  step_t               step;
  wstep_t              wstep;
  lanes_t              rd;
  lanes_t              wr;

  always #1 clk = !clk;

  dzg_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .iterctl_sched_pre     (pre),
      .iterctl_sched_cfg     (cfg),
      .iterctl_sched_cancel  (1'b0),
      .sched_iterctl_pre_ok  (pre_ok),
      .sched_iterctl_launch  (launch),
      .sched_iterctl_last_out(last_out),
      .sched_iterctl_landed  (landed),
      .sched_all_step        (step),
      .sched_qpp_wstep       (wstep)
  );

  dzg_qpp dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .iterctl_qpp_setup (setup),
      .iterctl_qpp_f1    (f1),
      .iterctl_qpp_f2    (f2),
      .iterctl_qpp_k     (k),
      .iterctl_qpp_geom  (geom),
      .qpp_iterctl_ready (ready),
      .iterctl_all_hi_pre(pre),
      .iterctl_all_hi_cfg(cfg),
      .sched_all_step    (step),
      .sched_qpp_wstep   (wstep),
      .qpp_all_rd        (rd),
      .qpp_xbar_wr       (wr)
  );

  // ===========================================================================
  // Reference addresses from the permutation and the access orders
  // ===========================================================================

  logic [15:0] pi_table           [  K_MAX];
  logic [15:0] order_table        [2*K_MAX];
  int          job_n;
  int          job_w;
  int          job_s0;
  int          errors = 0;
  int          rd_checked = 0;
  int          wr_checked = 0;
  int          halves_checked = 0;

  function automatic int workers_of(input int k_value);
    int n = 1;
    for (int i = 1; i <= 5; i++) begin
      if ((1 << i) <= NW && k_value % (1 << i) == 0 && (k_value >> i) >= 32) n = 1 << i;
    end
    return n;
  endfunction

  // n-th step of a segment's reads or writes in the order table
  function automatic int order_step(input bit write, input bit seg, input int n);
    int base;
    base = write ? job_w : 0;
    if (seg) base += job_s0;
    return int'(order_table[base+n]);
  endfunction

  function automatic int seg_steps(input bit seg);
    return seg ? job_w - job_s0 : job_s0;
  endfunction

  task automatic check_access(input string side, input lanes_t got, input bit code, input int t,
                              input int control_step);
    int pos, bank, row, fold, per_fold;
    logic [GROUPS-1:0] groups;
    if (control_step != t) begin
      $error("%s: step control %0d where the order gives %0d", side, control_step, t);
      errors++;
    end
    for (int i = 0; i < NW; i++) begin
      if (got.active[i] != (i < job_n)) begin
        $error("%s t %0d: worker %0d active %b", side, t, i, got.active[i]);
        errors++;
      end
    end
    for (int i = 0; i < job_n; i++) begin
      pos  = code ? int'(pi_table[i*job_w+t]) : i * job_w + t;
      bank = pos / job_w;
      row  = pos % job_w;
      fold = row / ROWS;
      if (int'(got.row) != row % ROWS || int'(got.fold) != fold
          || int'(got.lane[i]) != fold * job_n + bank) begin
        $error("%s code %0d t %0d worker %0d: got row %0d fold %0d lane %0d, expected %0d %0d %0d",
               side, code, t, i, got.row, got.fold, got.lane[i], row % ROWS, fold,
               fold * job_n + bank);
        errors++;
      end
    end
    per_fold = (job_n + GROUP_SIZE - 1) / GROUP_SIZE;
    groups   = '0;
    for (int g = 0; g < GROUPS; g++) begin
      groups[g] = (g >= fold * per_fold) && (g < (fold + 1) * per_fold);
    end
    if (got.group_en != groups) begin
      $error("%s t %0d: group enables %b, expected %b", side, t, got.group_en, groups);
      errors++;
    end
  endtask

  // ===========================================================================
  // Monitor: each access against the control two cycles earlier
  // ===========================================================================

  step_t  step_d1;
  step_t  step_d2;
  wstep_t wstep_d1;
  wstep_t wstep_d2;
  bit     code_rd_d1;
  bit     code_rd_d2;
  bit     code_wr;
  bit     code_wr_d1;
  bit     code_wr_d2;
  bit     hi_open = 1'b0;
  int     rd_count       [2];
  int     wr_count       [2];
  int     hi_steps       [2];

  // every step of both segments read and written in the half-iteration
  task automatic check_counts(input string when);
    for (int seg = 0; seg < 2; seg++) begin
      if (rd_count[seg] != hi_steps[seg] || wr_count[seg] != hi_steps[seg]) begin
        $error("%s: segment %0d has %0d reads and %0d writes of %0d steps", when, seg,
               rd_count[seg], wr_count[seg], hi_steps[seg]);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    step_d1    <= step;
    step_d2    <= step_d1;
    wstep_d1   <= wstep;
    wstep_d2   <= wstep_d1;
    code_rd_d1 <= cfg.code;
    code_rd_d2 <= code_rd_d1;
    if (step.valid && step.seg_first && !step.seg) code_wr <= cfg.code;
    code_wr_d1 <= code_wr;
    code_wr_d2 <= code_wr_d1;
    if (rst_n) begin
      if (rd.valid != step_d2.valid || wr.valid != wstep_d2.valid) begin
        $error("valid mismatch: read %b/%b write %b/%b", rd.valid, step_d2.valid, wr.valid,
               wstep_d2.valid);
        errors++;
      end
      // the writes of a half-iteration land before the next one's first read
      if (step_d2.valid && step_d2.seg_first && !step_d2.seg) begin
        if (hi_open) begin
          check_counts("half-iteration end");
          halves_checked++;
        end
        hi_open  = 1'b1;
        hi_steps = '{seg_steps(1'b0), seg_steps(1'b1)};
        rd_count = '{0, 0};
        wr_count = '{0, 0};
      end
      if (rd.valid && step_d2.valid) begin
        if (rd_count[step_d2.seg] >= seg_steps(step_d2.seg)) begin
          $error("read beyond the end of segment %0d", step_d2.seg);
          errors++;
        end else begin
          check_access("read", rd, code_rd_d2, order_step(1'b0, step_d2.seg, rd_count[step_d2.seg]),
                       int'(step_d2.step));
        end
        rd_count[step_d2.seg]++;
        rd_checked++;
      end
      if (wr.valid && wstep_d2.valid) begin
        if (wr_count[wstep_d2.seg] >= seg_steps(wstep_d2.seg)) begin
          $error("write beyond the end of segment %0d", wstep_d2.seg);
          errors++;
        end else begin
          check_access("write", wr, code_wr_d2, order_step(
                       1'b1, wstep_d2.seg, wr_count[wstep_d2.seg]), int'(wstep_d2.step));
        end
        wr_count[wstep_d2.seg]++;
        wr_checked++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic announce(input bit code, input bit first);
    @(posedge clk);
    while (!pre_ok || (code && !ready)) @(posedge clk);
    pre               <= 1'b1;
    cfg.code          <= code;
    cfg.first_of_job  <= first;
    cfg.first_of_code <= 1'b0;
    cfg.geom          <= geom;
    @(posedge clk);
    pre <= 1'b0;
  endtask

  string test_name;

  initial begin
    string dir, path;
    int fd, k_value, f1_value, f2_value, cases, halves;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "qpp";
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    if (!$value$plusargs("halves=%d", halves)) halves = 4;
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    cases = 0;
    while ($fscanf(
        fd, "%d %d %d", k_value, f1_value, f2_value
    ) == 3) begin
      // a new job only after the previous one has landed
      while (!landed) @(posedge clk);
      path = $sformatf("%s/pi_%0d.hex", dir, cases);
      $readmemh(path, pi_table, 0, k_value - 1);
      job_n  = workers_of(k_value);
      job_w  = k_value / job_n;
      job_s0 = (job_w + 1) / 2;
      path   = $sformatf("%s/order_%0d_w%0d.hex", dir, cases, job_w);
      $readmemh(path, order_table, 0, 2 * job_w - 1);
      @(posedge clk);
      setup       <= 1'b1;
      f1          <= QPP_W'(f1_value);
      f2          <= QPP_W'(f2_value);
      k           <= K_W'(k_value);
      geom.n_log2 <= NLOG_W'($clog2(job_n));
      geom.w      <= K_W'(job_w);
      geom.s0     <= SEG_W'((job_w + 1) / 2);
      geom.s1     <= SEG_W'(job_w / 2);
      @(posedge clk);
      setup <= 1'b0;
      for (int h = 1; h <= halves; h++) announce(h % 2 == 0, h == 1);
      cases++;
    end
    $fclose(fd);
    while (!landed) @(posedge clk);
    repeat (4) @(posedge clk);
    check_counts("last half-iteration");
    halves_checked++;
    if (!dut.u_qpp_checker.last_complete()) begin
      $error("last half-iteration incomplete");
      errors++;
    end
    $display("tb_qpp: %0d cases, %0d half-iterations, %0d reads and %0d writes checked, %0d errors",
             cases, halves_checked, rd_checked, wr_checked, errors);
    if (errors != 0 || rd_checked == 0 || wr_checked == 0 || halves_checked != cases * halves) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule

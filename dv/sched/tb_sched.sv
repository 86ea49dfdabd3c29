// =============================================================================
// tb_sched.sv : scheduler streams against the reference schedule
// =============================================================================

module tb;
  import dzg_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic    clk = 1'b0;
  logic    rst_n = 1'b0;
  logic    pre = 1'b0;
  hi_cfg_t cfg = '0;
  logic    cancel;
  logic    cancel_on = 1'b0;
  logic    pre_ok;
  logic    launch;
  logic    last_out;
  logic    landed;
  step_t   step;
  wstep_t  wstep;

  always #1 clk = !clk;

  assign cancel = cancel_on && last_out;

  dzg_sched dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .iterctl_sched_pre     (pre),
      .iterctl_sched_cfg     (cfg),
      .iterctl_sched_cancel  (cancel),
      .sched_iterctl_pre_ok  (pre_ok),
      .sched_iterctl_launch  (launch),
      .sched_iterctl_last_out(last_out),
      .sched_iterctl_landed  (landed),
      .sched_all_step        (step),
      .sched_qpp_wstep       (wstep)
  );

  // ===========================================================================
  // Expected events
  // ===========================================================================

  typedef struct {
    int cycle;
    int seg;
    int step;
    int seg_first;
    int seg_last;
    int win_first;
    int win_last;
    int nii_valid;
    int nii_fold;
    int nii_row;
  } event_t;

  event_t rd_expect       [$];
  event_t wr_expect       [$];
  int     last_out_expect [$];
  int     cycle = 0;
  int     errors = 0;
  int     checked = 0;
  bit     check_on = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && check_on && step.valid) begin
      event_t e;
      if (rd_expect.size() == 0) begin
        $error("unexpected step at %0d", cycle);
        errors++;
      end else begin
        e = rd_expect.pop_front();
        if (e.cycle != cycle || e.seg != int'(step.seg) || e.step != int'(step.step)
            || e.seg_first != int'(step.seg_first) || e.seg_last != int'(step.seg_last)
            || e.win_first != int'(step.win_first) || e.win_last != int'(step.win_last)
            || e.nii_valid != int'(step.nii_valid)
            || (e.nii_valid != 0 && (e.nii_fold != int'(step.nii_fold)
                                     || e.nii_row != int'(step.nii_row)))) begin
          $error(
              "step at %0d: got seg %0d step %0d flags %b%b%b%b nii %b %0d %0d, expected cycle %0d seg %0d step %0d flags %0d%0d%0d%0d nii %0d %0d %0d",
              cycle, step.seg, step.step, step.seg_first, step.seg_last, step.win_first,
              step.win_last, step.nii_valid, step.nii_fold, step.nii_row, e.cycle, e.seg, e.step,
              e.seg_first, e.seg_last, e.win_first, e.win_last, e.nii_valid, e.nii_fold, e.nii_row);
          errors++;
        end
        checked++;
      end
    end
    if (rst_n && check_on && wstep.valid) begin
      event_t e;
      if (wr_expect.size() == 0) begin
        $error("unexpected write step at %0d", cycle);
        errors++;
      end else begin
        e = wr_expect.pop_front();
        if (e.cycle != cycle || e.seg != int'(wstep.seg) || e.step != int'(wstep.step)
            || e.seg_first != int'(wstep.win_first)) begin
          $error(
              "write step at %0d: got seg %0d step %0d first %b, expected cycle %0d seg %0d step %0d first %0d",
              cycle, wstep.seg, wstep.step, wstep.win_first, e.cycle, e.seg, e.step, e.seg_first);
          errors++;
        end
        checked++;
      end
    end
    if (rst_n && check_on && last_out) begin
      if (last_out_expect.size() == 0 || last_out_expect[0] != cycle) begin
        $error("last output flag at %0d", cycle);
        errors++;
      end else begin
        void'(last_out_expect.pop_front());
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // announce at the first cycle allowed and queue the expected events
  task automatic announce(input int fd, input int n, input int w, input int s0, input int s1,
                          input int code, input int next_c0, input int count, output int pre_cycle);
    int kind;
    event_t e;
    @(posedge clk);
    while (!pre_ok) @(posedge clk);
    pre              <= 1'b1;
    cfg.code         <= code[0];
    cfg.first_of_job <= 1'b0;
    cfg.geom.n_log2  <= NLOG_W'($clog2(n));
    cfg.geom.w       <= K_W'(w);
    cfg.geom.s0      <= SEG_W'(s0);
    cfg.geom.s1      <= SEG_W'(s1);
    pre_cycle = cycle + 1;
    for (int i = 0; i < count; i++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          kind,
          e.cycle,
          e.seg,
          e.step,
          e.seg_first,
          e.seg_last,
          e.win_first,
          e.win_last,
          e.nii_valid,
          e.nii_fold,
          e.nii_row
      ));
      e.cycle += pre_cycle + PRE_LEAD;
      if (kind == 0) rd_expect.push_back(e);
      else wr_expect.push_back(e);
    end
    last_out_expect.push_back(pre_cycle + PRE_LEAD + next_c0 - 1);
    @(posedge clk);
    pre <= 1'b0;
  endtask

  string test_name;

  initial begin
    string path;
    int fd, k, n, w, s0, s1, code, next_c0, count, pre_cycle, last_pre, last_next, halves;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sched";
    if (!$value$plusargs("sched=%s", path)) path = "sched.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    last_pre = -1;
    halves   = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d", k, n, w, s0, s1, code, next_c0, count
    ) == 8) begin
      announce(fd, n, w, s0, s1, code, next_c0, count, pre_cycle);
      if (last_pre >= 0 && pre_cycle != last_pre + last_next) begin
        $error("K %0d announced at %0d, expected %0d", k, pre_cycle, last_pre + last_next);
        errors++;
      end
      last_pre  = pre_cycle;
      last_next = next_c0;
      halves++;
    end
    $fclose(fd);

    // the last write lands at c0' + 1
    while (!landed) @(posedge clk);
    if (cycle != last_pre + PRE_LEAD + last_next + 1) begin
      $error("landed at %0d, expected %0d", cycle, last_pre + PRE_LEAD + last_next + 1);
      errors++;
    end
    repeat (4) @(posedge clk);

    // a cancel in the last output cycle withholds the announced half-iteration
    if (rd_expect.size() != 0 || wr_expect.size() != 0) begin
      $error("%0d steps and %0d write steps missing", rd_expect.size(), wr_expect.size());
      errors++;
    end

    // a cancel in the last output cycle withholds the announced half-iteration
    check_on = 1'b0;
    @(posedge clk);
    while (!pre_ok) @(posedge clk);
    pre      <= 1'b1;
    cfg.geom <= '{n_log2: 3'd5, w: 13'd192, s0: 12'd96, s1: 12'd96};
    @(posedge clk);
    pre <= 1'b0;
    @(posedge clk);
    while (!pre_ok) @(posedge clk);
    pre <= 1'b1;
    @(posedge clk);
    pre <= 1'b0;
    cancel_on <= 1'b1;
    while (!last_out) @(posedge clk);
    cancel_on <= 1'b0;
    repeat (PRE_LEAD + 20) begin
      @(posedge clk);
      if (step.valid || wstep.valid) begin
        $error("step after a cancel at %0d", cycle);
        errors++;
      end
    end
    if (!landed) begin
      $error("not landed after a cancel");
      errors++;
    end

    $display("tb_sched: %0d half-iterations, %0d events checked, %0d errors", halves, checked,
             errors);
    if (errors != 0) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule

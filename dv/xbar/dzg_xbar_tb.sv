// =============================================================================
// dzg_xbar_tb.sv : random permutation test of the crossbar
// =============================================================================

module dzg_xbar_tb;

  import dzg_pkg::*;

  localparam int Cycles  = 20000;
  localparam int MaxLog2 = $clog2(NW);

  typedef enum int {
    MODE_LINEAR = 0,
    MODE_QPP    = 1,
    MODE_RANDOM = 2
  } mode_e;

  typedef struct {
    int    n_log2;
    mode_e mode;
    int    w;
    int    f1;
    int    f2;
    int    fold;
    int    perm[NW];
  } job_t;

  typedef struct {
    logic               valid;
    logic [ROW_W-1:0]   row;
    logic [GROUPS-1:0]  group_en;
    ext_word_t [NW-1:0] data;
  } wr_expect_t;

  typedef struct {
    logic [NW-1:0]      active;
    ext_word_t [NW-1:0] data;
  } rd_expect_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  lanes_t                 qpp_all_rd;
  ext_word_t [    NW-1:0] extmem_xbar_rd_data;
  ext_word_t [    NW-1:0] xbar_siso_rd_data;
  lanes_t                 qpp_xbar_wr;
  ext_word_t [    NW-1:0] siso_xbar_wr_data;
  logic                   xbar_extmem_wr_valid;
  logic      [GROUPS-1:0] xbar_extmem_wr_group_en;
  logic      [ ROW_W-1:0] xbar_extmem_wr_row;
  ext_word_t [    NW-1:0] xbar_extmem_wr_data;

  dzg_xbar u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .qpp_all_rd             (qpp_all_rd),
      .extmem_xbar_rd_data    (extmem_xbar_rd_data),
      .xbar_siso_rd_data      (xbar_siso_rd_data),
      .qpp_xbar_wr            (qpp_xbar_wr),
      .siso_xbar_wr_data      (siso_xbar_wr_data),
      .xbar_extmem_wr_valid   (xbar_extmem_wr_valid),
      .xbar_extmem_wr_group_en(xbar_extmem_wr_group_en),
      .xbar_extmem_wr_row     (xbar_extmem_wr_row),
      .xbar_extmem_wr_data    (xbar_extmem_wr_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Permutation sources
  // ===========================================================================

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // product of the distinct primes of k
  function automatic int radical(int k);
    int r = 1;
    for (int p = 2; p <= k; p++) begin
      if (k % p == 0) begin
        r *= p;
        while (k % p == 0) k /= p;
      end
    end
    return r;
  endfunction

  function automatic job_t new_job();
    job_t job;
    int   n;
    int   k;
    job.n_log2 = $urandom_range(0, MaxLog2);
    n          = 1 << job.n_log2;
    job.mode   = mode_e'($urandom_range(0, 2));
    // below GROUP_SIZE workers the sub-block fits one lane row range
    job.w      = $urandom_range((n > 1) ? 32 : K_MIN, (n < GROUP_SIZE) ? ROWS : K_MAX / n);
    k          = n * job.w;
    do job.f1 = $urandom_range(1, k - 1); while (gcd(job.f1, k) != 1);
    job.f2   = (radical(k) * $urandom_range(1, 64)) % k;
    // a fold exists only from GROUP_SIZE workers on
    job.fold = (n < GROUP_SIZE) ? 0 : $urandom_range(0, NW / n - 1);
    begin
      int order[$];
      for (int j = 0; j < n; j++) order.push_back(j);
      order.shuffle();
      for (int j = 0; j < NW; j++) job.perm[j] = (j < n) ? order[j] : j;
    end
    return job;
  endfunction

  // lanes of step t, with random lanes on the inactive workers
  function automatic lanes_t job_lanes(job_t job, int t, logic valid);
    lanes_t lanes;
    int     n = 1 << job.n_log2;
    int     row;
    int     bank                [NW];
    int     fold;
    bit     used                [NW];

    lanes        = '0;
    lanes.valid  = valid;
    lanes.active = NW'((64'd1 << n) - 64'd1);
    for (int j = 0; j < NW; j++) lanes.lane[j] = LANE_W'($urandom_range(0, NW - 1));

    t    = t % job.w;
    fold = job.fold;
    case (job.mode)
      MODE_LINEAR: begin
        row = t % ROWS;
        for (int j = 0; j < n; j++) bank[j] = j;
      end
      MODE_QPP: begin
        longint k = longint'(n) * job.w;
        for (int j = 0; j < n; j++) begin
          longint x = longint'(j) * longint'(job.w) + longint'(t);
          longint pos = (longint'(job.f1) * x + longint'(job.f2) * x * x) % k;
          bank[j] = int'(pos / longint'(job.w));
          if (j == 0) row = int'(pos % longint'(job.w));
          else if (int'(pos % longint'(job.w)) != row) $fatal(1, "QPP rows differ across workers");
        end
        // the fold follows the row where the sub-block is longer than a lane
        fold = (n < GROUP_SIZE) ? 0 : row / ROWS;
        row  = row % ROWS;
      end
      default: begin
        row = $urandom_range(0, ROWS - 1);
        for (int j = 0; j < n; j++) bank[j] = job.perm[j];
      end
    endcase

    for (int j = 0; j < n; j++) begin
      if (used[bank[j]]) $fatal(1, "bank %0d used twice", bank[j]);
      used[bank[j]] = 1'b1;
      lanes.lane[j] = LANE_W'(fold * n + bank[j]);
    end
    lanes.row      = ROW_W'(row);
    lanes.fold     = FOLD_W'(fold);
    lanes.group_en = fold_groups(NLOG_W'(job.n_log2), FOLD_W'(fold));
    return lanes;
  endfunction

  function automatic ext_word_t [NW-1:0] random_words();
    ext_word_t [NW-1:0] words;
    for (int i = 0; i < NW; i++) words[i] = ext_word_t'($urandom());
    return words;
  endfunction

  // ===========================================================================
  // Stimulus and expectations
  // ===========================================================================

  int                              cycle;
  bit                              running;
  job_t                            rd_job;
  job_t                            wr_job;
  int                              rd_step;
  int                              wr_step;
  int                              rd_left;
  int                              wr_left;
  logic                            rd_prev_valid;
  logic       [NW-1:0]             rd_prev_active;
  logic       [NW-1:0][LANE_W-1:0] rd_prev_lane;
  wr_expect_t                      wr_expect      [int];
  rd_expect_t                      rd_expect      [int];
  int                              rd_checks      [MaxLog2+1];
  int                              wr_checks      [MaxLog2+1];
  int                              rd_n_log2_at   [int];
  int                              wr_n_log2_at   [int];
  int                              errors;
  int                              idle_checks;

  initial begin
    rst_n               = 1'b0;
    running             = 1'b0;
    cycle               = 0;
    errors              = 0;
    idle_checks         = 0;
    qpp_all_rd          = '0;
    qpp_xbar_wr         = '0;
    extmem_xbar_rd_data = '0;
    siso_xbar_wr_data   = '0;
    rd_prev_valid       = 1'b0;
    rd_left             = 0;
    wr_left             = 0;
    foreach (rd_checks[n]) begin
      rd_checks[n] = 0;
      wr_checks[n] = 0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // one cycle of traffic, issued after the edge
  task automatic drive_cycle();
    @(posedge clk);
    if (running) begin
      automatic int                  c = cycle + 1;
      automatic lanes_t              rd_lanes;
      automatic lanes_t              wr_lanes;
      automatic ext_word_t  [NW-1:0] rd_words = random_words();
      automatic ext_word_t  [NW-1:0] wr_words = random_words();
      automatic wr_expect_t          wr_exp;
      automatic rd_expect_t          rd_exp;

      if (rd_left == 0) begin
        rd_job  = new_job();
        rd_step = $urandom_range(0, rd_job.w - 1);
        rd_left = $urandom_range(1, 200);
      end
      if (wr_left == 0) begin
        wr_job  = new_job();
        wr_step = $urandom_range(0, wr_job.w - 1);
        wr_left = $urandom_range(1, 200);
      end

      // read lanes now, their data next cycle, words two cycles after that
      rd_lanes = job_lanes(rd_job, rd_step, ($urandom_range(0, 7) != 0));
      if (rd_lanes.valid) rd_step++;
      rd_left--;
      if (rd_prev_valid) begin
        rd_exp.active = rd_prev_active;
        for (int i = 0; i < NW; i++) rd_exp.data[i] = rd_words[rd_prev_lane[i]];
        rd_expect[c+XBAR_RD_LAT]    = rd_exp;
        rd_n_log2_at[c+XBAR_RD_LAT] = $clog2(int'($countones(rd_prev_active)));
      end

      // write lanes and words now, lane words XBAR_WR_LAT later
      wr_lanes = job_lanes(wr_job, wr_step, ($urandom_range(0, 7) != 0));
      if (wr_lanes.valid) wr_step++;
      wr_left--;
      wr_exp.valid    = wr_lanes.valid;
      wr_exp.row      = wr_lanes.row;
      wr_exp.group_en = wr_lanes.group_en;
      wr_exp.data     = '0;
      for (int j = 0; j < NW; j++) begin
        if (wr_lanes.active[j]) wr_exp.data[wr_lanes.lane[j]] = wr_words[j];
      end
      wr_expect[c+XBAR_WR_LAT]    = wr_exp;
      wr_n_log2_at[c+XBAR_WR_LAT] = wr_job.n_log2;

      qpp_all_rd          <= rd_lanes;
      extmem_xbar_rd_data <= rd_words;
      qpp_xbar_wr         <= wr_lanes;
      siso_xbar_wr_data   <= wr_words;
      rd_prev_valid  = rd_lanes.valid;
      rd_prev_active = rd_lanes.active;
      rd_prev_lane   = rd_lanes.lane;
    end else begin
      qpp_all_rd  <= '0;
      qpp_xbar_wr <= '0;
      rd_prev_valid = 1'b0;
    end
  endtask

  initial forever drive_cycle();

  // ===========================================================================
  // Output checks, mid-cycle
  // ===========================================================================

  task automatic check_cycle();
    @(negedge clk);
    if (rst_n && wr_expect.exists(cycle)) begin
      automatic wr_expect_t e = wr_expect[cycle];
      if (xbar_extmem_wr_valid !== e.valid) begin
        errors++;
        $error("cycle %0d: write valid %b, expected %b", cycle, xbar_extmem_wr_valid, e.valid);
      end else if (e.valid) begin
        wr_checks[wr_n_log2_at[cycle]]++;
        if ((xbar_extmem_wr_row !== e.row) || (xbar_extmem_wr_group_en !== e.group_en) ||
            (xbar_extmem_wr_data !== e.data)) begin
          errors++;
          $error("cycle %0d: write row %0d groups %b data %h, expected %0d %b %h", cycle,
                 xbar_extmem_wr_row, xbar_extmem_wr_group_en, xbar_extmem_wr_data, e.row,
                 e.group_en, e.data);
        end
      end
      wr_expect.delete(cycle);
    end else if (xbar_extmem_wr_valid !== 1'b0) begin
      errors++;
      $error("cycle %0d: write valid without a write lane set", cycle);
    end else begin
      idle_checks++;
    end

    if (rst_n && rd_expect.exists(cycle)) begin
      automatic rd_expect_t e = rd_expect[cycle];
      rd_checks[rd_n_log2_at[cycle]]++;
      for (int i = 0; i < NW; i++) begin
        if (e.active[i] && (xbar_siso_rd_data[i] !== e.data[i])) begin
          errors++;
          $error("cycle %0d: worker %0d read %h, expected %h", cycle, i, xbar_siso_rd_data[i],
                 e.data[i]);
        end
      end
      rd_expect.delete(cycle);
    end
  endtask

  initial forever check_cycle();

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_for(int n);
    running <= 1'b0;
    rst_n   <= 1'b0;
    repeat (n) @(posedge clk);
    wr_expect.delete();
    rd_expect.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  initial begin
    bit enough;
    reset_for(4);
    running <= 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    // reset in the middle of traffic
    reset_for(3);
    running <= 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    running <= 1'b0;
    repeat (6) @(posedge clk);

    enough = 1'b1;
    for (int n = 0; n <= MaxLog2; n++) begin
      $display("N = %2d: %0d read checks, %0d write checks", 1 << n, rd_checks[n], wr_checks[n]);
      if (rd_checks[n] < 100 || wr_checks[n] < 100) enough = 1'b0;
    end
    if (errors != 0 || !enough) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS: NW = %0d, %0d idle cycles checked", NW, idle_checks);
    end
    $finish;
  end

endmodule

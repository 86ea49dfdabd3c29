// =============================================================================
// dzg_xbar_extmem_tb.sv : linear and QPP round trips through extmem
// =============================================================================

module dzg_xbar_extmem_tb;

  import dzg_pkg::*;

  localparam int Jobs    = 60;
  localparam int MaxLog2 = $clog2(NW);
  localparam int RdLat   = EXT_RD_LAT + XBAR_RD_LAT;

  typedef struct {
    logic [NW-1:0]      active;
    ext_word_t [NW-1:0] data;
  } rd_expect_t;

  // ===========================================================================
  // DUT pair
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

  dzg_xbar u_xbar (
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

  dzg_extmem u_extmem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .qpp_all_rd             (qpp_all_rd),
      .extmem_xbar_rd_data    (extmem_xbar_rd_data),
      .xbar_extmem_wr_valid   (xbar_extmem_wr_valid),
      .xbar_extmem_wr_group_en(xbar_extmem_wr_group_en),
      .xbar_extmem_wr_row     (xbar_extmem_wr_row),
      .xbar_extmem_wr_data    (xbar_extmem_wr_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Job geometry
  // ===========================================================================

  int n_log2;
  int n;
  int w;
  int k;
  int f1;
  int f2;

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int radical(int value);
    int r = 1;
    for (int p = 2; p <= value; p++) begin
      if (value % p == 0) begin
        r *= p;
        while (value % p == 0) value /= p;
      end
    end
    return r;
  endfunction

  function automatic int qpp(int x);
    longint lx = longint'(x);
    return int'((longint'(f1) * lx + longint'(f2) * lx * lx) % longint'(k));
  endfunction

  // lanes of step t; natural positions of the workers go to pos
  function automatic lanes_t step_lanes(int t, bit interleaved, logic valid, output int pos[NW]);
    lanes_t lanes;
    int     row;
    lanes        = '0;
    lanes.valid  = valid;
    lanes.active = NW'((64'd1 << n) - 64'd1);
    for (int j = 0; j < NW; j++) begin
      pos[j]        = -1;
      lanes.lane[j] = LANE_W'($urandom_range(0, NW - 1));
    end
    for (int j = 0; j < n; j++) begin
      pos[j] = interleaved ? qpp(j * w + t) : j * w + t;
    end
    row = pos[0] % w;
    for (int j = 0; j < n; j++) begin
      if (pos[j] % w != row) $fatal(1, "workers disagree on the row");
      lanes.lane[j] = LANE_W'((row / ROWS) * n + pos[j] / w);
    end
    lanes.row      = ROW_W'(row % ROWS);
    lanes.fold     = FOLD_W'(row / ROWS);
    lanes.group_en = fold_groups(NLOG_W'(n_log2), FOLD_W'(row / ROWS));
    return lanes;
  endfunction

  // ===========================================================================
  // Cycle driver and read checks
  // ===========================================================================

  int         cycle;
  rd_expect_t rd_expect[int];
  int         checks   [MaxLog2+1];
  int         errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic issue(lanes_t rd_lanes, ext_word_t [NW-1:0] rd_words, lanes_t wr_lanes,
                       ext_word_t [NW-1:0] wr_words);
    @(posedge clk);
    if (rd_lanes.valid) begin
      rd_expect_t e;
      e.active                 = rd_lanes.active;
      e.data                   = rd_words;
      rd_expect[cycle+1+RdLat] = e;
    end
    qpp_all_rd        <= rd_lanes;
    qpp_xbar_wr       <= wr_lanes;
    siso_xbar_wr_data <= wr_words;
  endtask

  task automatic check_cycle();
    @(negedge clk);
    if (rd_expect.exists(cycle)) begin
      automatic rd_expect_t e = rd_expect[cycle];
      checks[n_log2]++;
      for (int i = 0; i < NW; i++) begin
        if (e.active[i] && (xbar_siso_rd_data[i] !== e.data[i])) begin
          errors++;
          $error("cycle %0d N %0d: worker %0d read %h, expected %h", cycle, n, i,
                 xbar_siso_rd_data[i], e.data[i]);
        end
      end
      rd_expect.delete(cycle);
    end
  endtask

  initial forever check_cycle();

  // ===========================================================================
  // Phases
  // ===========================================================================

  function automatic ext_word_t salted(int position, int salt);
    return ext_word_t'(position ^ salt);
  endfunction

  task automatic run_job();
    int                 salt_a = $urandom_range(0, 16383);
    int                 salt_b = salt_a ^ $urandom_range(1, 16383);
    int                 lag = $urandom_range(1, 40);
    int                 pos                                        [NW];
    lanes_t             idle = '0;
    lanes_t             rd_lanes;
    lanes_t             wr_lanes;
    ext_word_t [NW-1:0] rd_words;
    ext_word_t [NW-1:0] wr_words;

    n_log2 = $urandom_range(0, MaxLog2);
    n      = 1 << n_log2;
    w      = $urandom_range((n > 1) ? 32 : K_MIN, (n < GROUP_SIZE) ? ROWS : K_MAX / n);
    k      = n * w;
    do f1 = $urandom_range(1, k - 1); while (gcd(f1, k) != 1);
    f2 = (radical(k) * $urandom_range(1, 64)) % k;

    // linear writes of A
    for (int t = 0; t < w; t++) begin
      wr_lanes = step_lanes(t, 1'b0, 1'b1, pos);
      for (int j = 0; j < NW; j++) wr_words[j] = (pos[j] >= 0) ? salted(pos[j], salt_a) : '1;
      issue(idle, '0, wr_lanes, wr_words);
    end
    // writes land XBAR_WR_LAT + 1 cycles after issue, so drain before reading
    repeat (XBAR_WR_LAT + 1) issue(idle, '0, idle, '0);

    // interleaved reads of A, each position rewritten with B lag steps later
    for (int t = 0; t < w + lag; t++) begin
      rd_lanes = step_lanes(t, 1'b1, t < w, pos);
      for (int j = 0; j < NW; j++) rd_words[j] = (pos[j] >= 0) ? salted(pos[j], salt_a) : '0;
      wr_lanes = step_lanes((t >= lag) ? t - lag : 0, 1'b1, t >= lag, pos);
      for (int j = 0; j < NW; j++) wr_words[j] = (pos[j] >= 0) ? salted(pos[j], salt_b) : '1;
      issue(rd_lanes, rd_words, wr_lanes, wr_words);
    end
    repeat (XBAR_WR_LAT + 1) issue(idle, '0, idle, '0);

    // linear reads of B
    for (int t = 0; t < w; t++) begin
      rd_lanes = step_lanes(t, 1'b0, 1'b1, pos);
      for (int j = 0; j < NW; j++) rd_words[j] = (pos[j] >= 0) ? salted(pos[j], salt_b) : '0;
      issue(rd_lanes, rd_words, idle, '0);
    end
    repeat (RdLat + 2) issue(idle, '0, idle, '0);
  endtask

  initial begin
    bit enough;
    rst_n             = 1'b0;
    cycle             = 0;
    errors            = 0;
    qpp_all_rd        = '0;
    qpp_xbar_wr       = '0;
    siso_xbar_wr_data = '0;
    foreach (checks[i]) checks[i] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int job = 0; job < Jobs; job++) run_job();

    enough = 1'b1;
    for (int i = 0; i <= MaxLog2; i++) begin
      $display("N = %2d: %0d reads checked", 1 << i, checks[i]);
      if (checks[i] == 0) enough = 1'b0;
    end
    if (errors != 0 || !enough || rd_expect.size() != 0) begin
      $error("FAIL: %0d errors, %0d reads never seen", errors, rd_expect.size());
    end else begin
      $display("PASS: NW = %0d", NW);
    end
    $finish;
  end

endmodule

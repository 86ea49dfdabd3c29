// =============================================================================
// tb_crc_loop.sv : in-loop CRC against a bit-serial reference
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
  logic                pre_ok;
  logic                launch;
  logic                last_out;
  logic                landed;
  step_t               step;
  wstep_t              wstep;
  logic                crc_setup = 1'b0;
  logic    [CRC_W-1:0] crc_poly = '0;
  geom_t               crc_geom = '0;
  logic                crc_check = 1'b0;
  logic    [   NW-1:0] hard_valid;
  logic    [   NW-1:0] hard;
  logic                verdict;
  logic                pass;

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

  dzg_crc_loop dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .iterctl_crc_setup  (crc_setup),
      .iterctl_crc_poly   (crc_poly),
      .iterctl_crc_geom   (crc_geom),
      .iterctl_crc_check  (crc_check),
      .sched_crc_wstep    (wstep),
      .siso_crc_hard_valid(hard_valid),
      .siso_crc_hard      (hard),
      .crc_iterctl_verdict(verdict),
      .crc_iterctl_pass   (pass)
  );

  int     errors = 0;
  int     verdicts = 0;
  int     passes = 0;

  // ===========================================================================
  // Workers: the bit of natural position i W + step, QPP_WR_LAT after the step
  // ===========================================================================

  bit     bits         [     K_MAX];
  int     workers = 1;
  int     sub_len = 32;
  wstep_t wstep_pipe   [QPP_WR_LAT];

  always @(posedge clk) begin
    wstep_pipe[0] <= wstep;
    for (int d = 1; d < QPP_WR_LAT; d++) wstep_pipe[d] <= wstep_pipe[d-1];
  end

  always_comb begin
    for (int i = 0; i < NW; i++) begin
      hard_valid[i] = wstep_pipe[QPP_WR_LAT-1].valid && (i < workers);
      hard[i]       = hard_valid[i] && bits[i*sub_len+int'(wstep_pipe[QPP_WR_LAT-1].step)];
    end
  end

  // ===========================================================================
  // Reference: bit-serial division, first bit highest
  // ===========================================================================

  function automatic bit [CRC_W-1:0] serial_crc(input int k, input bit [CRC_W-1:0] poly);
    bit [CRC_W:0] rem;
    rem = '0;
    for (int p = 0; p < k; p++) begin
      rem = {rem[CRC_W-1:0], bits[p]};
      if (rem[CRC_W]) rem ^= {1'b1, poly};
    end
    return rem[CRC_W-1:0];
  endfunction

  // ===========================================================================
  // One half-iteration through the real scheduler
  // ===========================================================================

  task automatic run_half(input geom_t geom, input bit d1);
    @(negedge clk);
    pre       = 1'b1;
    cfg       = '0;
    cfg.code  = !d1;
    cfg.geom  = geom;
    crc_check = d1;
    @(negedge clk);
    pre = 1'b0;
    @(negedge clk);
    while (!landed) @(negedge clk);
  endtask

  // Expected verdict of the D1 that just ran, compared with the remainder
  // the combine left in its accumulator
  bit [CRC_W-1:0] expect_rem;
  bit             expect_pending = 0;
  int             job_k;

  always @(posedge clk) begin
    if (rst_n && verdict) begin
      verdicts++;
      if (!expect_pending) begin
        $error("verdict without a checked D1");
        errors++;
      end else if (pass != (expect_rem == '0) || dut.acc_q != expect_rem) begin
        $error("K %0d: verdict pass %0d remainder %06h, expected %06h", job_k, pass, dut.acc_q,
               expect_rem);
        errors++;
      end
      if (pass) passes++;
      expect_pending <= 0;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic fill_bits(input int k, input bit [CRC_W-1:0] poly, input int kind);
    bit [CRC_W-1:0] rem;
    for (int p = 0; p < k; p++) bits[p] = 1'($urandom);
    // kind 0 random, 1 valid codeword, 2 valid with one bit flipped
    if (kind != 0) begin
      for (int p = k - CRC_W; p < k; p++) bits[p] = 1'b0;
      rem = serial_crc(k, poly);
      for (int p = 0; p < CRC_W; p++) bits[k-CRC_W+p] = rem[CRC_W-1-p];
      if (kind == 2) bits[$urandom_range(0, k-1)] ^= 1'b1;
    end
  endtask

  task automatic run_job(input int k, input bit [CRC_W-1:0] poly, input int setup_gap);
    geom_t geom;
    geom    = geom_of_k(K_W'(k));
    job_k   = k;
    workers = 1 << geom.n_log2;
    sub_len = int'(geom.w);
    @(negedge clk);
    crc_setup = 1'b1;
    crc_poly  = poly;
    crc_geom  = geom;
    @(negedge clk);
    crc_setup = 1'b0;
    crc_poly  = CRC_W'($urandom);
    repeat (setup_gap) @(negedge clk);
    for (int h = 1; h <= 4; h++) begin
      fill_bits(k, poly, (h == 1) ? 1 : $urandom_range(0, 2));
      if (h[0]) begin
        expect_rem     = serial_crc(k, poly);
        expect_pending = 1;
      end
      run_half(geom, h[0]);
      if (h[0]) begin
        repeat (NW + 8) @(negedge clk);
        if (expect_pending) begin
          $error("K %0d: no verdict after D1 %0d", k, h);
          errors++;
          expect_pending = 0;
        end
      end
    end
  endtask

  int fixed_k[] = '{40, 56, 64, 120, 136, 248, 264, 512, 1024, 1088, 2048, 6128, 6136, 6144};
  bit [CRC_W-1:0] polys[] = '{24'h864CFB, 24'h800063};
  string test_name;

  initial begin
    int jobs;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "crc_loop";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (fixed_k[i]) run_job(fixed_k[i], polys[i%2], 2);
    for (int n = 0; n < jobs; n++) begin
      bit [CRC_W-1:0] poly;
      poly = ($urandom_range(0, 2) == 0) ? CRC_W'($urandom) : polys[n%2];
      run_job(8 * $urandom_range(5, 768), poly, $urandom_range(0, 6));
    end
    repeat (10) @(posedge clk);

    $display("tb_crc_loop: %0d verdicts, %0d passes", verdicts, passes);
    if (verdicts != 2 * (fixed_k.size() + jobs) || passes < fixed_k.size()) begin
      $error("%0d verdicts, %0d passes", verdicts, passes);
      errors++;
    end
    if (errors != 0) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule

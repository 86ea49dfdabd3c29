// =============================================================================
// tb_crc_loop.sv : in-loop CRC against a bit-serial reference
// =============================================================================

module tb;
  import dzg_pkg::*;

  localparam int HB_LAT = 34;
  localparam int WSTEP_LEAD = IN_LAT + SISO_LAT - QPP_WR_LAT;
  localparam int HI_EXTRA = 46;

  // The drop is registered once in iterctl and tested one cycle before the
  // queue output register, so the verdict must come this early.
  localparam int VERDICT_LIMIT = HB_LAT - 2;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               crc_setup = 1'b0;
  logic   [CRC_W-1:0] crc_poly = '0;
  geom_t              crc_geom = '0;
  logic               crc_check = 1'b0;
  wstep_t             wstep = '0;
  logic   [   NW-1:0] hard_valid;
  logic   [   NW-1:0] hard;
  logic               verdict;
  logic               pass;

  always #1 clk = !clk;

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

  int errors = 0;
  int verdicts = 0;
  int passes = 0;
  int expect_passes = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Write order of one half-iteration
  // ===========================================================================

  // Entry t is the write step whose control time is c0 + t: slot t / 2,
  // segment t mod 2. Segment 0 reads down from S0 - 1 and segment 1 up from
  // S0, each in windows laid out from the middle, short one first, and a
  // window is written in the reverse of its read order from the slot after
  // its last read.
  wstep_t order[];

  function automatic void build_order(input int w);
    int s0;
    int lead;
    int len;
    int first_len;
    int last;
    int read_slot;
    int write_slot;
    int t;
    s0 = (w + 1) / 2;
    lead = s0 - w / 2;
    order = new[2 * (s0 + WIN_LEN) + 2];
    foreach (order[i]) order[i] = '0;
    for (int s = 0; s < 2; s++) begin
      len       = (s == 0) ? s0 : w / 2;
      first_len = len - WIN_LEN * ((len + WIN_LEN - 1) / WIN_LEN - 1);
      for (int j = 0; j < len; j++) begin
        last = (j < first_len) ? first_len - 1
                               : first_len + WIN_LEN * ((j - first_len) / WIN_LEN + 1) - 1;
        read_slot = j + s * lead;
        write_slot = 2 * (last + s * lead) + 1 - read_slot;
        t = 2 * write_slot + s;
        if (order[t].valid) begin
          $error("W %0d: two writes at slot %0d segment %0d", w, write_slot, s);
          errors++;
        end
        order[t].valid     = 1'b1;
        order[t].seg       = 1'(s);
        order[t].win_first = j == last;
        order[t].step      = K_W'((s == 0) ? s0 - 1 - j : s0 + j);
      end
    end
  endfunction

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
  // Verdict check and latency
  // ===========================================================================

  bit [CRC_W-1:0] expect_rem;
  bit             expect_pending = 0;
  int             job_k;
  bit             in_d2 = 0;
  int             d1_last_out = -1;
  int             d2_first_write = -1;
  int             verdict_cycle = -1;
  int             after_end;
  int             after_write;
  bit             latency_done = 0;

  always @(posedge clk) begin
    if (rst_n && verdict) begin
      verdicts++;
      verdict_cycle <= cycle;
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
    if (hard_valid[0] && crc_check) d1_last_out <= cycle;
    if (hard_valid[0] && in_d2 && d2_first_write < 0) d2_first_write <= cycle + XBAR_WR_LAT;
  end

  // both events of a D1 are known once the D2 has written and the verdict came
  always @(negedge clk) begin
    if (in_d2 && !latency_done && verdict_cycle >= 0 && d2_first_write >= 0) begin
      latency_done = 1;
      after_end    = verdict_cycle - d1_last_out;
      after_write  = verdict_cycle - d2_first_write;
      $display(
          "K %0d N %0d: verdict %0d cycles after the last D1 output, %0d after the first D2 write",
          job_k, workers, after_end, after_write);
      if (after_write > VERDICT_LIMIT) begin
        $error("K %0d: verdict %0d cycles after the first D2 write, limit %0d", job_k, after_write,
               VERDICT_LIMIT);
        errors++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // one half-iteration of c0' - c0 = 2 S0 + 46 cycles from a falling edge,
  // writes WSTEP_LEAD after their control time
  task automatic run_half(input geom_t geom, input bit d1);
    int length;
    length = 2 * int'(geom.s0) + HI_EXTRA;
    build_order(int'(geom.w));
    crc_check = d1;
    in_d2     = !d1;
    if (!d1) begin
      d2_first_write = -1;
      latency_done   = 0;
    end else begin
      verdict_cycle = -1;
    end
    for (int t = 0; t < length; t++) begin
      wstep = (t >= WSTEP_LEAD && t - WSTEP_LEAD < order.size()) ? order[t-WSTEP_LEAD] : '0;
      @(negedge clk);
    end
    wstep = '0;
  endtask

  // kind 0 random, 1 codeword, 2 codeword with one bit flipped
  task automatic fill_bits(input int k, input bit [CRC_W-1:0] poly, input int kind);
    bit [CRC_W-1:0] rem;
    for (int p = 0; p < k; p++) bits[p] = 1'($urandom);
    if (kind != 0) begin
      for (int p = k - CRC_W; p < k; p++) bits[p] = 1'b0;
      rem = serial_crc(k, poly);
      for (int p = 0; p < CRC_W; p++) bits[k-CRC_W+p] = rem[CRC_W-1-p];
      if (kind == 2) bits[$urandom_range(0, k-1)] ^= 1'b1;
    end
  endtask

  // setup pulse of a job, from the next falling edge
  task automatic start_job(input int k, input bit [CRC_W-1:0] poly);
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
  endtask

  task automatic run_halves(input int k, input bit [CRC_W-1:0] poly, input int halves,
                            input int setup_gap, input bit fixed);
    geom_t geom;
    int    kind;
    geom = geom_of_k(K_W'(k));
    repeat (setup_gap) @(negedge clk);
    for (int h = 1; h <= halves; h++) begin
      if (h == 1) kind = 1;
      else if (fixed && h == 3) kind = 2;
      else kind = $urandom_range(0, 2);
      fill_bits(k, poly, kind);
      if (h[0]) begin
        expect_rem     = serial_crc(k, poly);
        expect_pending = 1;
        if (expect_rem == '0) expect_passes++;
      end
      run_half(geom, h[0]);
      if (!h[0] && expect_pending) begin
        $error("K %0d: no verdict by the end of D2 %0d", k, h);
        errors++;
        expect_pending = 0;
      end
      if (!h[0] && !latency_done) begin
        $error("K %0d: verdict latency not measured in D2 %0d", k, h);
        errors++;
      end
      if (!fixed && $urandom_range(0, 3) == 0) repeat ($urandom_range(1, 20)) @(negedge clk);
    end
    crc_check = 1'b0;
    in_d2     = 0;
  endtask

  task automatic run_job(input int k, input bit [CRC_W-1:0] poly, input int setup_gap,
                         input bit fixed);
    start_job(k, poly);
    run_halves(k, poly, 4, setup_gap, fixed);
  endtask

  // ===========================================================================
  // Next job's setup during a combine
  // ===========================================================================

  // A job stopped by agreement after a D1 leaves its combine running, and the
  // next job's setup may land in any cycle of it. The combine is then dropped,
  // and the pass must never show without the verdict, which is due N + 4
  // cycles after the last D1 output.
  int lone_passes = 0;
  int setup_cycle = -1;
  int setup_hits = 0;

  always @(posedge clk) begin
    if (crc_setup) setup_cycle <= cycle;
    if (rst_n && pass && !verdict) begin
      $error("pass without a verdict in cycle %0d", cycle);
      lone_passes++;
      errors++;
    end
  end

  // Job k stops after D1 3, which holds a codeword, and job next_k is set up
  // `delay` cycles after the last output of that D1
  task automatic run_stopped_job(input int k, input bit [CRC_W-1:0] poly, input int next_k,
                                 input bit [CRC_W-1:0] next_poly, input int delay);
    geom_t geom;
    int    last_out;
    int    verdict_due;
    int    verdicts_before;
    int    late_verdicts;
    geom = geom_of_k(K_W'(k));
    start_job(k, poly);
    run_halves(k, poly, 2, 2, 1);

    fill_bits(k, poly, 1);
    expect_rem      = serial_crc(k, poly);
    expect_pending  = 1;
    verdicts_before = verdicts;
    fork
      begin
        run_half(geom, 1);
        crc_check = 1'b0;
      end
      begin
        int outputs = 0;
        while (outputs < int'(geom.w)) begin
          @(posedge clk);
          if (hard_valid[0]) outputs++;
        end
        last_out    = cycle;
        verdict_due = last_out + workers + 4;
        repeat (delay - 1) @(posedge clk);
        start_job(next_k, next_poly);
      end
    join

    if (setup_cycle != last_out + delay) begin
      $error("K %0d: setup landed in cycle %0d, meant for %0d", k, setup_cycle, last_out + delay);
      errors++;
    end
    late_verdicts = verdicts - verdicts_before;
    if (setup_cycle > verdict_due && late_verdicts != 1) begin
      $error("K %0d: %0d verdicts for D1 3 with the setup %0d cycles after its last output", k,
             late_verdicts, delay);
      errors++;
    end
    // the dropped combine gives no verdict after the setup
    if (setup_cycle < verdict_due && late_verdicts != 0) begin
      $error("K %0d: verdict for D1 3 after the next setup, %0d cycles after its last output", k,
             delay);
      errors++;
    end
    if (setup_cycle == verdict_due) setup_hits++;
    expect_pending = 0;

    run_halves(next_k, next_poly, 2, 2, 1);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // W = 32, 33, 34, 40, 192 and 767 at both builds, with the short windows
  int                fixed_k   [];
  bit    [CRC_W-1:0] polys     [] = '{24'h864CFB, 24'h800063, 24'h5D6DCA, 24'hC00000};
  string             test_name;

  // stopped jobs, each followed by the next one in the list
  int                stop_k    [] = '{48, 416, 1088, 6144};

  task automatic run_setup_sweep();
    foreach (stop_k[i]) begin
      geom_t geom;
      int    hits;
      geom = geom_of_k(K_W'(stop_k[i]));
      hits = setup_hits;
      for (int delay = 1; delay <= (1 << geom.n_log2) + 8; delay++) begin
        run_stopped_job(stop_k[i], polys[i%polys.size()], stop_k[(i+1)%stop_k.size()],
                        polys[(i+1)%polys.size()], delay);
      end
      if (setup_hits != hits + 1) begin
        $error("K %0d: no setup landed in the verdict cycle", stop_k[i]);
        errors++;
      end
    end
    $display("tb_crc_loop: %0d verdicts, %0d setups in the verdict cycle, %0d passes without one",
             verdicts, setup_hits, lone_passes);
  endtask

  initial begin
    int jobs;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "crc_loop";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    if (NW >= 32) fixed_k = '{1024, 1056, 1088, 40, 6136, 6144, 264, 136, 56, 120, 2048, 6128};
    else fixed_k = '{256, 264, 272, 40, 6136, 1536, 320, 6144, 1088, 56, 120};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("SETUP_IN_COMBINE")) begin
      run_setup_sweep();
      if (errors != 0) begin
        $display("TEST %s FAIL", test_name);
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST %s PASS", test_name);
      $finish;
    end

    foreach (fixed_k[i]) run_job(fixed_k[i], polys[i%polys.size()], 2, 1);
    for (int n = 0; n < jobs; n++) begin
      bit [CRC_W-1:0] poly;
      int             pick;
      pick = $urandom_range(0, 3);
      case (pick)
        0: poly = CRC_W'($urandom);
        1: poly = CRC_W'($urandom) & ~CRC_W'(1);
        default: poly = polys[n%2];
      endcase
      run_job(8 * $urandom_range(5, 768), poly, $urandom_range(0, 6), 0);
    end
    repeat (10) @(posedge clk);

    $display("tb_crc_loop: %0d verdicts, %0d passes, %0d expected", verdicts, passes,
             expect_passes);
    if (verdicts != 2 * (fixed_k.size() + jobs) || passes != expect_passes
        || passes < fixed_k.size() || verdicts - passes < fixed_k.size()) begin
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

// =============================================================================
// tb_egress.sv : egress unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import dzg_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic hard_rst_n;
  logic soft_reset = 1'b0;

  always #1.302 clk = ~clk;

  logic                   m_axis_tvalid;
  logic                   m_axis_tready = 1'b0;
  logic      [      63:0] m_axis_tdata;
  logic                   m_axis_tlast;
  logic                   m_axis_tuser;
  logic                   xbar_extmem_wr_valid = 1'b0;
  logic      [GROUPS-1:0] xbar_extmem_wr_group_en = '0;
  logic      [ ROW_W-1:0] xbar_extmem_wr_row = '0;
  ext_word_t [    NW-1:0] xbar_extmem_wr_data = '0;
  hi_cfg_t                iterctl_all_hi_cfg = '0;
  logic                   egress_iterctl_hb_free;
  logic                   egress_iterctl_hb_half;
  logic                   iterctl_egress_hb_claim = 1'b0;
  logic                   iterctl_egress_done = 1'b0;
  done_t                  iterctl_egress_job = '0;
  logic                   egress_regs_status_valid;
  status_t                egress_regs_status;
  logic                   egress_regs_out_packet;

  dzg_egress u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hard_rst_n              (hard_rst_n),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (m_axis_tready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tuser            (m_axis_tuser),
      .regs_all_soft_reset     (soft_reset),
      .xbar_extmem_wr_valid    (xbar_extmem_wr_valid),
      .xbar_extmem_wr_group_en (xbar_extmem_wr_group_en),
      .xbar_extmem_wr_row      (xbar_extmem_wr_row),
      .xbar_extmem_wr_data     (xbar_extmem_wr_data),
      .iterctl_all_hi_cfg      (iterctl_all_hi_cfg),
      .egress_iterctl_hb_free  (egress_iterctl_hb_free),
      .egress_iterctl_hb_half  (egress_iterctl_hb_half),
      .iterctl_egress_hb_claim (iterctl_egress_hb_claim),
      .iterctl_egress_done     (iterctl_egress_done),
      .iterctl_egress_job      (iterctl_egress_job),
      .egress_regs_status_valid(egress_regs_status_valid),
      .egress_regs_status      (egress_regs_status),
      .egress_regs_out_packet  (egress_regs_out_packet)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint done_cycle = 0;
  longint first_valid_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk)
    if (m_axis_tvalid && first_valid_cycle < done_cycle)
      first_valid_cycle <= cycle;

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Worker count from the geometry rule, written apart from geom_of_k
  function automatic int workers_of(int k);
    int n = 1;
    for (int p = 2; p <= 32 && p <= NW; p *= 2) begin
      if ((k % p) == 0 && (k / p) >= 32) n = p;
    end
    return n;
  endfunction

  // Remainder step: r = (r x + bit) mod G
  function automatic logic [23:0] crc_step(logic [23:0] r, logic [23:0] poly, bit b);
    return {r[22:0], b} ^ (r[23] ? poly : 24'h0);
  endfunction

  // ===========================================================================
  // Expected beats
  // ===========================================================================

  typedef struct {
    logic [63:0] data;
    logic        user;
    int          tag;
    int          k;
  } beat_t;

  beat_t exp_q[$];
  int    jobs_done_out = 0;
  int    aborts_expected = 0;
  int    aborts_seen = 0;
  int    crc_passes = 0;
  int    crc_fails = 0;
  int    status_seen = 0;

  function automatic logic [63:0] status_word(int tag, int halves, bit checked, bit pass,
                                              bit aborted, int err, int k);
    status_t s;
    s             = '0;
    s.tag         = TAG_W'(tag);
    s.halves      = HALF_W'(halves);
    s.crc_checked = checked;
    s.crc_pass    = pass;
    s.aborted     = aborted;
    s.err         = err_e'(err);
    s.k           = 16'(k);
    return 64'(s);
  endfunction

  // ===========================================================================
  // Stream sink and monitor
  // ===========================================================================

  int          ready_pct = 100;
  bit          ready_random = 1'b1;
  logic [63:0] status_q            [$];
  bit          open_packet = 1'b0;
  logic [63:0] last_status;
  int          beats_seen = 0;

  always @(negedge clk) m_axis_tready = ($urandom_range(0, 99) < ready_pct);

  always @(posedge clk) begin
    if (hard_rst_n && m_axis_tvalid && m_axis_tready) begin
      beats_seen++;
      checks++;
      if (exp_q.size() == 0) begin
        $error("unexpected beat %h user %0d", m_axis_tdata, m_axis_tuser);
        errors++;
      end else begin
        beat_t e;
        e = exp_q.pop_front();
        if (m_axis_tdata !== e.data || m_axis_tuser !== e.user || m_axis_tlast !== e.user) begin
          $error("beat mismatch: got %h user %0d last %0d, expected %h user %0d (tag %0d)",
                 m_axis_tdata, m_axis_tuser, m_axis_tlast, e.data, e.user, e.tag);
          errors++;
        end
      end
      if (m_axis_tuser) begin
        open_packet = 1'b0;
        status_q.push_back(m_axis_tdata);
        if (m_axis_tdata[23]) aborts_seen++;
        if (m_axis_tdata[21] && m_axis_tdata[22]) crc_passes++;
        if (m_axis_tdata[21] && !m_axis_tdata[22]) crc_fails++;
        jobs_done_out++;
      end else begin
        open_packet = 1'b1;
      end
    end
  end

  // status pulse follows the accepted status beat by one cycle
  always @(posedge clk) begin
    if (hard_rst_n && egress_regs_status_valid) begin
      status_seen++;
      checks++;
      if (status_q.size() == 0) begin
        $error("register status pulse with no status beat");
        errors++;
      end else begin
        last_status = status_q.pop_front();
        if (64'(egress_regs_status) !== last_status) begin
          $error("register status %h differs from the status beat %h", egress_regs_status,
                 last_status);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Iteration control model
  // ===========================================================================

  bit bfm_abort = 1'b0;
  bit bfm_busy = 1'b0;

  task automatic idle_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // One half-iteration: every lane row of every fold, in random order
  task automatic write_half(int k, int n, int half, ref bit bits[]);
    int w;
    int folds;
    int order [$];
    w     = k / n;
    folds = (w + ROWS - 1) / ROWS;
    for (int f = 0; f < folds; f++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (f * ROWS + r < w) order.push_back(f * ROWS + r);
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      int f;
      int r;
      if (bfm_abort) return;
      f                          = order[i] / ROWS;
      r                          = order[i] % ROWS;
      xbar_extmem_wr_valid       = 1'b1;
      xbar_extmem_wr_row         = ROW_W'(r);
      xbar_extmem_wr_group_en    = fold_groups(NLOG_W'($clog2(n)), FOLD_W'(f));
      iterctl_all_hi_cfg.hb_half = 1'(half);
      for (int l = 0; l < NW; l++) begin
        ext_word_t word;
        word = ext_word_t'($urandom());
        if (l >= f * n && l < (f + 1) * n) word.hard = bits[(l-f*n)*w+order[i]];
        xbar_extmem_wr_data[l] = word;
      end
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) begin
        xbar_extmem_wr_valid = 1'b0;
        idle_cycles($urandom_range(1, 3));
      end
    end
    xbar_extmem_wr_valid = 1'b0;
  endtask

  // Claim, optional half-iterations, done. Expected beats are queued first.
  task automatic run_job(int k, int fill, int tag, int crc_sel, logic [23:0] poly, int err,
                         bit force_pass);
    bit           bits    [];
    int           n;
    int           halves;
    int           half;
    int           t;
    logic  [23:0] r;
    logic  [63:0] beat;
    bit           checked;
    done_t        job;

    n      = workers_of(k);
    halves = $urandom_range(1, 30);
    bits   = new[k];
    foreach (bits[i]) bits[i] = (i < fill) ? 1'b0 : 1'($urandom());

    // make the last 24 output bits a CRC parity
    t = k - fill;
    if (force_pass && t > 24) begin
      r = '0;
      for (int m = 0; m < t - 24; m++) r = crc_step(r, poly, bits[fill+m]);
      for (int m = 0; m < 24; m++) r = crc_step(r, poly, 1'b0);
      for (int m = 0; m < 24; m++) bits[k-24+m] = r[23-m];
    end

    // expected beats
    if (err == 0) begin
      r    = '0;
      beat = '0;
      for (int m = 0; m < t; m++) begin
        r = crc_step(r, poly, bits[fill+m]);
        beat[m%64] = bits[fill+m];
        if (m % 64 == 63 || m == t - 1) begin
          exp_q.push_back('{data: beat, user: 1'b0, tag: tag, k: k});
          beat = '0;
        end
      end
      checked = (crc_sel == 1) || (crc_sel == 2);
      exp_q.push_back('{data: status_word(tag, halves, checked, checked && (r == 0), 0, 0, k),
                      user: 1'b1, tag: tag, k: k});
    end else begin
      exp_q.push_back('{data: status_word(tag, 0, 0, 0, 0, err, k), user: 1'b1, tag: tag, k: k
                      });
    end

    // claim
    while (!egress_iterctl_hb_free) begin
      if (bfm_abort) return;
      @(negedge clk);
    end
    half = egress_iterctl_hb_half;
    iterctl_egress_hb_claim = 1'b1;
    @(negedge clk);
    iterctl_egress_hb_claim = 1'b0;

    // half-iterations, the last one with the output bits
    if (err == 0) begin
      int extra;
      extra = $urandom_range(0, 2);
      for (int h = 0; h < extra; h++) begin
        bit noise[];
        noise = new[k];
        foreach (noise[i]) noise[i] = 1'($urandom());
        write_half(k, n, half, noise);
      end
      write_half(k, n, half, bits);
    end
    if (bfm_abort) return;

    job                 = '0;
    job.tag             = TAG_W'(tag);
    job.k               = K_FIELD_W'(k);
    job.fill            = FILL_W'(fill);
    job.halves          = HALF_W'(halves);
    job.crc_sel         = crc_sel_e'(crc_sel);
    job.crc_poly        = poly;
    job.err             = err_e'(err);
    job.hb_half         = 1'(half);
    iterctl_egress_done = 1'b1;
    iterctl_egress_job  = job;
    done_cycle          = cycle;
    @(negedge clk);
    iterctl_egress_done = 1'b0;
    iterctl_egress_job  = '0;
  endtask

  // ===========================================================================
  // Job lists
  // ===========================================================================

  int ks[$];
  localparam int WIDE_KS[2] = '{16'h2028, 16'hFFF8};
  int next_tag = 1;

  function automatic int random_k();
    return 8 * $urandom_range(5, 768);
  endfunction

  function automatic logic [23:0] random_poly(int sel);
    if (sel == 1) return 24'h864CFB;
    if (sel == 2) return 24'h800063;
    return 24'($urandom());
  endfunction

  task automatic run_list(int count, bit with_errors);
    bfm_busy = 1'b1;
    for (int i = 0; i < count && !bfm_abort; i++) begin
      int k;
      int fill;
      int sel;
      int err;
      k    = (i < ks.size()) ? ks[i] : random_k();
      fill = $urandom_range(0, (k - 1 < 63) ? k - 1 : 63);
      if ($urandom_range(0, 3) == 0) fill = 0;
      sel = $urandom_range(0, 2);
      err = (with_errors && $urandom_range(0, 5) == 0) ? $urandom_range(1, 10) : 0;
      // a K error may come with any 16-bit field
      if (err == int'(ERR_K) && $urandom_range(0, 1) == 0) k = $urandom_range(16'hFFFF, 16'h2000);
      if (ready_random && $urandom_range(0, 3) == 0) ready_pct = $urandom_range(5, 100);
      run_job(k, fill, next_tag, sel, random_poly(sel), err, $urandom_range(0, 1) == 1);
      next_tag++;
      if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(1, 40));
    end
    xbar_extmem_wr_valid    = 1'b0;
    iterctl_egress_hb_claim = 1'b0;
    iterctl_egress_done     = 1'b0;
    bfm_busy                = 1'b0;
  endtask

  task automatic drain(int limit);
    int c = 0;
    while ((exp_q.size() != 0 || m_axis_tvalid) && c < limit) begin
      @(negedge clk);
      c++;
    end
    if (exp_q.size() != 0) begin
      $error("%0d beats still expected after %0d cycles", exp_q.size(), limit);
      errors++;
    end
  endtask

  // ===========================================================================
  // Soft reset in mid-packet
  // ===========================================================================

  // Expected after the reset: the presented beat, then an aborted status beat
  // when that leaves the packet open. The request comes first and the
  // datapath reset lands a cycle later, as the top level builds them.
  task automatic soft_reset_now();
    bit          presented;
    logic [63:0] data;
    logic        user;
    bit          open_after;
    int          tag;
    int          k;

    presented = m_axis_tvalid;
    data      = m_axis_tdata;
    user      = m_axis_tuser;
    if (presented) begin
      checks++;
      if (exp_q.size() == 0 || exp_q[0].data !== data || exp_q[0].user !== user) begin
        $error("presented beat differs from the expected head");
        errors++;
      end
    end
    tag        = (exp_q.size() != 0) ? exp_q[0].tag : 0;
    k          = (exp_q.size() != 0) ? exp_q[0].k : 0;
    open_after = presented ? !user : open_packet;

    soft_reset = 1'b1;
    bfm_abort  = 1'b1;
    exp_q.delete();
    if (presented) exp_q.push_back('{data: data, user: user, tag: tag, k: k});
    if (open_after) begin
      aborts_expected++;
      exp_q.push_back('{data: status_word(tag, 0, 0, 0, 1, 11, k), user: 1'b1, tag: tag, k: k});
    end

    idle_cycles(1);
    rst_n = 1'b0;
    while (bfm_busy) @(negedge clk);
    xbar_extmem_wr_valid    = 1'b0;
    iterctl_egress_hb_claim = 1'b0;
    iterctl_egress_done     = 1'b0;
    idle_cycles($urandom_range(2, 12));
    soft_reset = 1'b0;
    idle_cycles(2);
    rst_n     = 1'b1;
    bfm_abort = 1'b0;
    idle_cycles($urandom_range(0, 12));
    ready_random = 1'b1;
    if (ready_pct == 0) ready_pct = 100;

    drain(50000);

    // the block must work normally afterwards
    ks = {1024 + 8 * $urandom_range(0, 100)};
    run_list(1, 1'b0);
    drain(50000);
  endtask

  task automatic soft_reset_in_packet();
    int wait_cycles;

    ks = {6144, 1024, 40};
    fork
      run_list(3, 1'b0);
    join_none

    // wait until a packet is open
    wait_cycles = 0;
    while (!open_packet && wait_cycles < 200000) begin
      @(negedge clk);
      wait_cycles++;
    end
    idle_cycles($urandom_range(0, 30));
    soft_reset_now();
  endtask

  // A status beat held at the reset is delivered and closes its packet
  task automatic soft_reset_on_status();
    int wait_cycles;

    ready_pct = 100;
    ks        = {40, 6144};
    fork
      run_list(2, 1'b0);
    join_none

    wait_cycles = 0;
    do begin
      @(posedge clk);
      #0.2;
      wait_cycles++;
    end while (!(m_axis_tvalid && m_axis_tuser) && wait_cycles < 200000);
    ready_random  = 1'b0;
    ready_pct     = 0;
    m_axis_tready = 1'b0;
    @(negedge clk);
    soft_reset_now();
  endtask

  // ===========================================================================
  // Latency from done to the first beat
  // ===========================================================================

  task automatic measure_latency(int err);
    ready_pct    = 100;
    ready_random = 1'b0;
    idle_cycles(20);
    run_job(1024, 0, next_tag, 1, 24'h864CFB, err, 1'b1);
    next_tag++;
    drain(10000);
    $display("done to first valid beat, %s job: %0d cycles", err ? "rejected" : "decoded",
             first_valid_cycle - done_cycle);
    ready_random = 1'b1;
  endtask

  // ===========================================================================
  // Backpressure does not block the second half
  // ===========================================================================

  task automatic stall_two_halves();
    int wait_cycles;
    ready_pct    = 0;
    ready_random = 1'b0;
    ks           = {1024, 2048};
    run_list(2, 1'b0);
    idle_cycles(20);
    checks++;
    if (egress_iterctl_hb_free) begin
      $error("a half is offered while both hold undelivered jobs");
      errors++;
    end
    ready_pct    = 100;
    ready_random = 1'b1;
    wait_cycles  = 0;
    while (!egress_iterctl_hb_free && wait_cycles < 10000) begin
      @(negedge clk);
      wait_cycles++;
    end
    drain(50000);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int jobs;
  int aborts_before_status;

  initial begin
    // a falling edge starts the reset whatever the initial state
    hard_rst_n = 1'b1;
    rst_n      = 1'b1;
    #0.1;
    hard_rst_n = 1'b0;
    rst_n      = 1'b0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    idle_cycles(3);
    hard_rst_n = 1'b1;
    idle_cycles(2);
    rst_n = 1'b1;
    idle_cycles(2);

    // directed sizes, then random ones
    ks = {40, 64, 1024, 6128, 6136, 6144, 48, 56, 128, 256, 4096, 6120};
    run_list(ks.size() + jobs, 1'b1);

    // K fields whose low 13 bits look legal
    foreach (WIDE_KS[i]) begin
      run_job(WIDE_KS[i], 0, next_tag, 0, '0, int'(ERR_K), 1'b0);
      next_tag++;
    end
    drain(200000);
    $display("random jobs done: %0d status beats, %0d CRC passes, %0d CRC fails", jobs_done_out,
             crc_passes, crc_fails);
    if (crc_passes == 0 || crc_fails == 0) begin
      $error("CRC verdicts not both exercised");
      errors++;
    end

    measure_latency(0);
    measure_latency(3);
    stall_two_halves();
    $display("two-half stall done");

    for (int i = 0; i < 6; i++) begin
      ready_pct = $urandom_range(20, 100);
      soft_reset_in_packet();
    end
    aborts_before_status = aborts_expected;
    for (int i = 0; i < 2; i++) soft_reset_on_status();
    checks++;
    if (aborts_expected != aborts_before_status) begin
      $error("soft reset on a held status beat expected an aborted beat");
      errors++;
    end
    $display("soft resets done: %0d aborted packets expected, %0d seen", aborts_expected,
             aborts_seen);
    if (aborts_expected == 0) begin
      $error("no soft reset hit an open packet");
      errors++;
    end

    idle_cycles(10);
    if (status_seen != jobs_done_out) begin
      $error("%0d register status pulses for %0d status beats", status_seen, jobs_done_out);
      errors++;
    end
    $display("%0d checks, %0d status beats, %0d errors", checks, jobs_done_out, errors);
    if (errors == 0 && checks > 0) $display("TEST egress PASS");
    else $error("TEST egress FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $error("timeout");
    $finish;
  end

endmodule

// =============================================================================
// tb_dzg_ingress.sv : unit testbench of the input parser and packer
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
  localparam int RATE_SLACK = 4;

  // ===========================================================================
  // Clock and resets
  // ===========================================================================

  logic clk;
  logic hard_rst_n;
  logic soft_reset;
  logic soft_reset_d;
  logic rst_n;

  initial begin
    clk        = 1'b0;
    hard_rst_n = 1'b1;
    soft_reset = 1'b0;
    // a falling edge, so that every asynchronous reset takes effect
    #1ps hard_rst_n = 1'b0;
  end

  always #1302ps clk = ~clk;

  // The datapath reset lands a cycle after the soft-reset request and ends
  // with it, as the top level builds it
  always @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) soft_reset_d <= 1'b0;
    else soft_reset_d <= soft_reset;
  end

  assign rst_n = hard_rst_n && !(soft_reset && soft_reset_d);

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                              s_axis_tvalid;
  logic                              s_axis_tready;
  logic  [         127:0]            s_axis_tdata;
  logic                              s_axis_tlast;
  logic  [     CRC_W-1:0]            poly_a;
  logic  [     CRC_W-1:0]            poly_b;
  logic                              llrbuf_free;
  logic                              llrbuf_half;
  logic                              claim;
  logic                              wr_valid;
  logic                              wr_half;
  logic  [    LANE_W-1:0]            wr_lane;
  logic  [LLR_ADDR_W-1:0]            wr_addr;
  logic  [LLR_WORD_W-1:0]            wr_data;
  logic                              tail_valid;
  logic                              tail_half;
  logic  [     TAILS-1:0][LLR_W-1:0] tails;
  logic                              desc_valid;
  logic                              desc_ready;
  desc_t                             desc;
  logic                              hdr_accepted;
  logic                              in_packet;

  dzg_ingress u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .hard_rst_n                (hard_rst_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tlast              (s_axis_tlast),
      .regs_all_soft_reset       (soft_reset),
      .regs_ingress_poly_a       (poly_a),
      .regs_ingress_poly_b       (poly_b),
      .llrbuf_ingress_free       (llrbuf_free),
      .llrbuf_ingress_half       (llrbuf_half),
      .ingress_llrbuf_claim      (claim),
      .ingress_llrbuf_wr_valid   (wr_valid),
      .ingress_llrbuf_wr_half    (wr_half),
      .ingress_llrbuf_wr_lane    (wr_lane),
      .ingress_llrbuf_wr_addr    (wr_addr),
      .ingress_llrbuf_wr_data    (wr_data),
      .ingress_llrbuf_tail_valid (tail_valid),
      .ingress_llrbuf_tail_half  (tail_half),
      .ingress_llrbuf_tails      (tails),
      .ingress_iterctl_desc_valid(desc_valid),
      .iterctl_ingress_desc_ready(desc_ready),
      .ingress_iterctl_desc      (desc),
      .ingress_regs_hdr_accepted (hdr_accepted),
      .ingress_regs_in_packet    (in_packet)
  );

  dzg_axis_source #(
      .DATA_W(128)
  ) u_source (
      .aclk         (clk),
      .aresetn      (hard_rst_n),
      .m_axis_tvalid(s_axis_tvalid),
      .m_axis_tready(s_axis_tready),
      .m_axis_tdata (s_axis_tdata),
      .m_axis_tlast (s_axis_tlast)
  );

  // ===========================================================================
  // Error reporting
  // ===========================================================================

  int errors = 0;
  string test_name;
  int checks = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST ingress FAIL: error limit reached");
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
    int                 id;
    int                 tag;
    int                 k;
    int                 fill;
    int                 f1;
    int                 f2;
    int                 max_iter;
    int                 alg;
    int                 crc_sel;
    int                 stop_mode;
    logic   [     38:0] reserved;
    int                 err;
    int                 beats;
    int                 half;
    logic   [CRC_W-1:0] poly;
    byte                llr         [];
    longint             first_cycle;
    longint             last_cycle;
    longint             desc_cycle;

    function automatic int header_err();
      if ((k % 8 != 0) || (k < K_MIN) || (k > K_MAX)) return int'(ERR_K);
      if ((fill > FILL_MAX) || (fill >= k)) return int'(ERR_FILLER);
      if ((f1 % 2 == 0) || (f1 >= k)) return int'(ERR_F1);
      if ((f2 % 2 == 1) || (f2 >= k)) return int'(ERR_F2);
      if (max_iter == 0) return int'(ERR_ITER);
      if (crc_sel == 3) return int'(ERR_CRC_SEL);
      if ((stop_mode % 2 == 1) && (crc_sel == 0)) return int'(ERR_STOP);
      if (reserved != '0) return int'(ERR_RESERVED);
      return int'(ERR_NONE);
    endfunction

    function automatic int full_beats();
      return 1 + (3 * k + 12 + 15) / 16;
    endfunction

    function automatic logic [127:0] header();
      hdr_t h;
      h           = '0;
      h.tag       = 16'(tag);
      h.k         = 16'(k);
      h.fill      = 16'(fill);
      h.f1        = 16'(f1);
      h.f2        = 16'(f2);
      h.max_iter  = ITER_W'(max_iter);
      h.alg       = alg_e'(alg);
      h.crc_sel   = crc_sel_e'(crc_sel);
      h.stop_mode = stop_mode_e'(stop_mode);
      h.reserved  = reserved;
      return 128'(h);
    endfunction
  endclass

  // K fields whose low 13 bits look legal (40 and 8184)
  localparam int WIDE_KS[2] = '{16'h2028, 16'hFFF8};

  int next_id = 0;
  job_c sent_jobs[int];
  int beat_job[$];
  int beat_index[$];

  function automatic job_c new_good_job(input int k, input int fill);
    job_c job;
    job           = new();
    job.id        = next_id++;
    job.tag       = $urandom_range(16'hFFFF);
    job.k         = k;
    job.fill      = fill;
    job.f1        = 2 * $urandom_range((k - 2) / 2) + 1;
    job.f2        = 2 * $urandom_range((k - 1) / 2);
    job.max_iter  = $urandom_range(15, 1);
    job.alg       = $urandom_range(1);
    job.crc_sel   = $urandom_range(2);
    job.stop_mode = (job.crc_sel == 0) ? 2 * $urandom_range(1) : $urandom_range(3);
    job.reserved  = '0;
    job.llr       = new[3 * k + 12];
    foreach (job.llr[n]) job.llr[n] = byte'($urandom_range(255));
    job.beats = job.full_beats();
    return job;
  endfunction

  function automatic int random_k();
    return 8 * $urandom_range(K_MAX / 8, K_MIN / 8);
  endfunction

  // Header with error code e as its lowest failing check, plus random later ones
  function automatic job_c new_bad_header_job(input int e);
    job_c job;
    int   pick;
    job = new_good_job(random_k(), 0);
    for (int extra = e; extra <= 8; extra++) begin
      if ((extra == e) || ($urandom_range(3) == 0)) begin
        case (extra)
          1: begin
            pick = $urandom_range(2);
            if (pick == 0) job.k = 8 * $urandom_range(4);
            else if (pick == 1) job.k = K_MAX + 8 * $urandom_range(100, 1);
            else job.k = $urandom_range(16'hFFFF, 16'h2000);
          end
          2: job.fill = $urandom_range(65535, FILL_MAX + 1);
          3:
          job.f1 = ($urandom_range(1) == 0) ? 2 * $urandom_range(20) : job.k + $urandom_range(100);
          4:
          job.f2 = ($urandom_range(1) == 0) ? 2 * $urandom_range(20) + 1 :
              job.k + $urandom_range(100);
          5: job.max_iter = 0;
          6: job.crc_sel = 3;
          7: begin
            if (e == 7) begin
              job.crc_sel   = 0;
              job.stop_mode = ($urandom_range(1) == 0) ? 1 : 3;
            end
          end
          default: job.reserved = {$urandom(), 7'($urandom())} | (39'(1) << $urandom_range(38));
        endcase
      end
    end
    if ((e == 1) && (job.k == 0)) job.k = 41;
    job.err   = e;
    job.beats = $urandom_range(6, 1);
    return job;
  endfunction

  function automatic void send(input job_c job);
    sent_jobs[job.id] = job;
    for (int b = 0; b < job.beats; b++) begin
      logic [127:0] data;
      if (b == 0) begin
        data = job.header();
      end else begin
        for (int i = 0; i < 16; i++) begin
          int n;
          n = 16 * (b - 1) + i;
          data[8*i+:8] = (n < job.llr.size()) ? 8'(job.llr[n]) : 8'($urandom_range(255));
        end
      end
      u_source.push(b == job.beats - 1, data);
      beat_job.push_back(job.id);
      beat_index.push_back(b);
    end
  endfunction

  // ===========================================================================
  // Expected buffer image
  // ===========================================================================

  function automatic int sat_llr(input byte value);
    if (value > LLR_MAX) return LLR_MAX;
    if (value < -LLR_MAX) return -LLR_MAX;
    return int'(value);
  endfunction

  // Natural position to lane and address, straight from the interface rules
  function automatic void place(input job_c job, input int stream, input int k, output int key,
                                output int row);
    geom_t geom;
    int    n;
    int    w;
    int    bank;
    int    r;
    int    lane;
    int    lane_row;
    geom     = geom_of_k(K_W'(job.k));
    n        = 1 << geom.n_log2;
    w        = job.k / n;
    bank     = k / w;
    r        = k % w;
    lane     = (r / ROWS) * n + bank;
    lane_row = r % ROWS;
    key      = lane * LLR_WORDS + stream * LANE_WORDS + lane_row / 16;
    row      = lane_row % 16;
  endfunction

  // ===========================================================================
  // Buffer model and write capture
  // ===========================================================================

  typedef logic [LLR_WORD_W-1:0] word_map_t[int];

  bit                          half_busy                [2];
  int                          half_job                 [2];
  word_map_t                   image                    [2];
  int                          image_writes             [2];
  logic      [TAILS*LLR_W-1:0] image_tails              [2];
  int                          tail_writes              [2];
  int                          release_at               [2];
  int                          release_delay_max = 30;

  job_c                        accepted                 [$];
  bit                          dropping = 1'b0;
  int                          dropped_beats = 0;
  int                          headers_seen = 0;
  int                          hdr_pulses = 0;
  int                          descs_seen = 0;
  int                          desc_ready_percent = 100;
  bit                          model_in_packet = 1'b0;
  int                          cut_job = -1;
  int                          cut_beat = -1;

  assign llrbuf_free = !half_busy[0] || !half_busy[1];
  assign llrbuf_half = !half_busy[0] ? 1'b0 : 1'b1;

  always @(posedge clk) begin
    if (!hard_rst_n || soft_reset) begin
      half_busy[0] <= 1'b0;
      half_busy[1] <= 1'b0;
      release_at[0] = -1;
      release_at[1] = -1;
    end else begin
      if (in_packet !== model_in_packet) fail("in-packet bit differs from the stream framing");

      // input beats
      if (s_axis_tvalid && s_axis_tready) begin
        int   id;
        int   b;
        job_c job;
        id  = beat_job.pop_front();
        b   = beat_index.pop_front();
        job = sent_jobs[id];
        if (dropping) begin
          dropped_beats++;
          if (claim) fail("claim on a beat that must be dropped");
          if (s_axis_tlast) dropping = 1'b0;
        end else if (b == 0) begin
          checks++;
          headers_seen++;
          if (!claim) fail("header accepted without a claim");
          if (half_busy[llrbuf_half]) fail("header accepted with no free half");
          job.half        = llrbuf_half;
          job.poly        = (job.crc_sel == 1) ? poly_a : (job.crc_sel == 2) ? poly_b : '0;
          job.first_cycle = cycle;
          half_busy[llrbuf_half] <= 1'b1;
          half_job[llrbuf_half] = id;
          image[llrbuf_half].delete();
          image_writes[llrbuf_half] = 0;
          tail_writes[llrbuf_half]  = 0;
          accepted.push_back(job);
        end else if (claim) begin
          fail("claim on a data beat");
        end
        if (s_axis_tlast) job.last_cycle = cycle;
        model_in_packet = !s_axis_tlast;

        // soft reset right after a chosen beat
        if ((id == cut_job) && (b == cut_beat)) begin
          soft_reset <= 1'b1;
          dropping = !s_axis_tlast;
          accepted.delete();
        end
      end else if (claim) begin
        fail("claim without a handshake");
      end

      if (hdr_accepted) hdr_pulses++;

      // buffer writes
      if (wr_valid) begin
        if (!half_busy[wr_half]) fail($sformatf("write to half %0d which is not loading", wr_half));
        image[wr_half][int'(wr_lane)*LLR_WORDS+int'(wr_addr)] = wr_data;
        image_writes[wr_half]++;
      end
      if (tail_valid) begin
        image_tails[tail_half] = tails;
        tail_writes[tail_half]++;
      end

      // descriptors
      if (desc_valid && desc_ready) begin
        check_desc(desc);
        descs_seen++;
      end

      // releases
      for (int h = 0; h < 2; h++) begin
        if (release_at[h] == 0) half_busy[h] <= 1'b0;
        if (release_at[h] >= 0) release_at[h]--;
      end
    end
  end

  always @(posedge clk) begin
    desc_ready <= ($urandom_range(99) < desc_ready_percent);
  end

  // Polynomial registers change now and then, as software would write them
  always @(posedge clk) begin
    if (!hard_rst_n) begin
      poly_a <= 24'h864CFB;
      poly_b <= 24'h800063;
    end else if ($urandom_range(9) == 0) begin
      poly_a <= 24'($urandom());
      poly_b <= 24'($urandom());
    end
  end

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  int words_checked = 0;
  int rows_checked = 0;

  function automatic void check_desc(input desc_t got);
    job_c job;
    int   h;
    checks++;
    if (accepted.size() == 0) begin
      fail("descriptor with no job in flight");
      return;
    end
    job            = accepted.pop_front();
    h              = job.half;
    job.desc_cycle = cycle;
    if (int'(got.tag) != job.tag)
      fail($sformatf("job %0d tag %h, expected %h", job.id, got.tag, job.tag));
    if (int'(got.err) != job.err)
      fail($sformatf("job %0d err %0d, expected %0d", job.id, got.err, job.err));
    if (int'(got.llr_half) != h)
      fail($sformatf("job %0d half %0d, expected %0d", job.id, got.llr_half, h));
    if (job.err == int'(ERR_NONE) || job.err == int'(ERR_SHORT) || job.err == int'(ERR_LONG)) begin
      if (int'(got.k) != job.k) fail($sformatf("job %0d k %0d", job.id, got.k));
      if (int'(got.fill) != job.fill) fail($sformatf("job %0d fill %0d", job.id, got.fill));
      if (int'(got.f1) != job.f1) fail($sformatf("job %0d f1 %0d", job.id, got.f1));
      if (int'(got.f2) != job.f2) fail($sformatf("job %0d f2 %0d", job.id, got.f2));
      if (int'(got.max_iter) != job.max_iter)
        fail($sformatf("job %0d max_iter %0d", job.id, got.max_iter));
      if (int'(got.alg) != job.alg) fail($sformatf("job %0d alg %0d", job.id, got.alg));
      if (int'(got.crc_sel) != job.crc_sel)
        fail($sformatf("job %0d crc_sel %0d", job.id, got.crc_sel));
      if (int'(got.stop_mode) != job.stop_mode)
        fail($sformatf("job %0d stop_mode %0d", job.id, got.stop_mode));
      if ((job.crc_sel != 0) && (got.crc_poly != job.poly)) begin
        fail($sformatf("job %0d crc_poly %h, expected %h", job.id, got.crc_poly, job.poly));
      end
    end

    // a K error carries the whole header field for the status beat
    if (job.err == int'(ERR_K)) begin
      if (got.k != K_FIELD_W'(job.k)) begin
        fail($sformatf("job %0d K field %h, expected %h", job.id, got.k, 16'(job.k)));
      end
    end

    if (job.err == int'(ERR_NONE) || job.err == int'(ERR_LONG)) begin
      check_image(job);
    end else if (job.err == int'(ERR_SHORT)) begin
      if (tail_writes[h] != 0) fail($sformatf("short job %0d wrote tails", job.id));
    end else begin
      if (image_writes[h] != 0 || tail_writes[h] != 0)
        fail($sformatf("rejected job %0d wrote the buffer", job.id));
    end

    release_at[h] = $urandom_range(release_delay_max);
  endfunction

  function automatic void check_image(input job_c job);
    int                                   h;
    logic      [WORD_ROWS-1:0][LLR_W-1:0] expected[int];
    bit        [WORD_ROWS-1:0]            defined [int];
    word_map_t                            written;
    string                                where;
    int                                   key;
    int                                   row;
    h = job.half;
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int k = 0; k < job.k; k++) begin
        int value;
        value = sat_llr(job.llr[stream*job.k+k]);
        if ((stream < 2) && (k < job.fill)) value = LLR_MAX;
        place(job, stream, k, key, row);
        if (!defined.exists(key)) begin
          defined[key]  = '0;
          expected[key] = '0;
        end
        if (defined[key][row])
          fail($sformatf("model places two LLRs at key %0d row %0d", key, row));
        defined[key][row]  = 1'b1;
        expected[key][row] = LLR_W'(value);
      end
    end
    if (image_writes[h] != defined.size()) begin
      fail($sformatf(
           "job %0d K %0d: %0d words written, expected %0d",
           job.id,
           job.k,
           image_writes[h],
           defined.size()
           ));
    end
    foreach (defined[key_i]) begin
      logic [WORD_ROWS-1:0][LLR_W-1:0] got;
      words_checked++;
      if (!image[h].exists(key_i)) begin
        fail($sformatf(
             "job %0d K %0d: lane %0d addr %0d never written",
             job.id,
             job.k,
             key_i / LLR_WORDS,
             key_i % LLR_WORDS
             ));
        continue;
      end
      got = image[h][key_i];
      for (int m = 0; m < WORD_ROWS; m++) begin
        if (defined[key_i][m]) begin
          rows_checked++;
          if (got[m] !== expected[key_i][m]) begin
            where = $sformatf(
                "job %0d K %0d lane %0d addr %0d row %0d",
                job.id,
                job.k,
                key_i / LLR_WORDS,
                key_i % LLR_WORDS,
                m
            );
            fail($sformatf(
                 "%s: %0d, expected %0d", where, llr_value(got[m]), llr_value(expected[key_i][m])));
          end
        end
      end
    end
    written = image[h];
    foreach (written[key_i]) begin
      if (!defined.exists(key_i))
        fail($sformatf("job %0d wrote stray word key %0d", job.id, key_i));
    end
    if (tail_writes[h] != 1) begin
      fail($sformatf("job %0d: %0d tail writes", job.id, tail_writes[h]));
    end else begin
      for (int t = 0; t < TAILS; t++) begin
        logic [LLR_W-1:0] got_tail;
        got_tail = image_tails[h][t*LLR_W+:LLR_W];
        if (got_tail !== LLR_W'(sat_llr(job.llr[3*job.k+t]))) begin
          fail($sformatf("job %0d tail %0d: %0d", job.id, t, llr_value(got_tail)));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((!u_source.idle() || (accepted.size() != 0)) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("timeout waiting for the jobs to drain");
    repeat (40) @(posedge clk);
  endtask

  task automatic run_job(input job_c job);
    send(job);
  endtask

  // One beat and one buffer word per cycle set the bound
  task automatic measure_rate(input int k);
    job_c   job;
    longint span;
    geom_t  geom;
    int     words;
    int     bound;
    job   = new_good_job(k, 0);
    geom  = geom_of_k(K_W'(k));
    words = STREAMS * (1 << geom.n_log2) * ((int'(geom.w) + WORD_ROWS - 1) / WORD_ROWS) + 1;
    bound = (job.beats > words + 1) ? job.beats : words + 1;
    send(job);
    wait_idle(20000);
    span = job.last_cycle - job.first_cycle + 1;
    $display(
        "RATE: K %0d, %0d beats, %0d words, %0d cycles from header to last beat, descriptor %0d after",
        k, job.beats, words, span, job.desc_cycle - job.last_cycle);
    checks++;
    if (span > bound + RATE_SLACK)
      fail($sformatf("K %0d took %0d cycles, bound %0d", k, span, bound));
  endtask

  initial begin
    job_c job;
    int   seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    u_source.enable      = 1'b1;
    u_source.gap_percent = 0;
    repeat (5) @(posedge clk);
    hard_rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // steady-state rate, no gaps, no back pressure
    desc_ready_percent = 100;
    release_delay_max  = 0;
    measure_rate(6144);
    measure_rate(6136);
    measure_rate(6128);
    measure_rate(1048);

    // geometry corners
    release_delay_max = 30;
    desc_ready_percent = 70;
    u_source.gap_percent = 25;
    run_job(new_good_job(40, 0));
    run_job(new_good_job(40, 33));
    run_job(new_good_job(64, 63));
    run_job(new_good_job(248, 17));
    run_job(new_good_job(264, 5));
    run_job(new_good_job(1048, 63));
    run_job(new_good_job(6136, 24));
    run_job(new_good_job(6128, 0));
    run_job(new_good_job(6144, 63));
    run_job(new_good_job(4088, 8));
    wait_idle(200000);

    // every header error, then length errors
    for (int e = 1; e <= 8; e++) begin
      repeat (3) run_job(new_bad_header_job(e));
    end
    foreach (WIDE_KS[i]) begin
      job       = new_bad_header_job(1);
      job.k     = WIDE_KS[i];
      job.beats = 1 + i;
      run_job(job);
    end
    for (int i = 0; i < 6; i++) begin
      job       = new_good_job(random_k(), $urandom_range(FILL_MAX));
      job.fill  = (job.fill < job.k) ? job.fill : 0;
      job.err   = int'(ERR_SHORT);
      job.beats = (i == 0) ? 1 : $urandom_range(job.full_beats() - 1, 1);
      run_job(job);
      job       = new_good_job(8 * $urandom_range(100, 5), 0);
      job.err   = int'(ERR_LONG);
      job.beats = job.full_beats() + $urandom_range(3, 1);
      run_job(job);
    end
    wait_idle(200000);

    // both halves held long, so that headers wait for a free half
    release_delay_max = 400;
    for (int i = 0; i < 6; i++) run_job(new_good_job(8 * $urandom_range(40, 5), 0));
    wait_idle(200000);
    release_delay_max = 30;

    // random mix
    for (int i = 0; i < 40; i++) begin
      int pick;
      pick = $urandom_range(9);
      if (pick < 6) begin
        int k;
        k   = (pick < 3) ? 8 * $urandom_range(64, 5) : random_k();
        job = new_good_job(k, $urandom_range((k - 1 < FILL_MAX) ? k - 1 : FILL_MAX));
      end else if (pick < 8) begin
        job = new_bad_header_job($urandom_range(8, 1));
      end else begin
        job       = new_good_job(8 * $urandom_range(80, 5), 0);
        job.err   = int'(ERR_SHORT);
        job.beats = $urandom_range(job.full_beats() - 1, 1);
      end
      run_job(job);
    end
    wait_idle(400000);

    // soft reset in the middle of a packet
    job      = new_good_job(1024, 0);
    cut_job  = job.id;
    cut_beat = 20;
    send(job);
    while (!soft_reset) @(posedge clk);
    repeat (6) begin
      @(posedge clk);
      checks++;
      if (s_axis_tready) fail("tready high during soft reset");
      if (!in_packet) fail("in-packet bit lost in soft reset");
    end
    soft_reset <= 1'b0;
    run_job(new_good_job(256, 3));
    run_job(new_good_job(6144, 0));
    wait_idle(100000);
    checks++;
    if (dropped_beats != job.beats - 21) begin
      fail($sformatf(
           "%0d beats dropped after soft reset, expected %0d", dropped_beats, job.beats - 21));
    end

    checks++;
    if (hdr_pulses != headers_seen)
      fail($sformatf("%0d header pulses for %0d headers", hdr_pulses, headers_seen));
    if (in_packet) fail("in packet at the end");

    $display(
        "ingress: %0d headers, %0d descriptors, %0d words and %0d rows compared, %0d checks, %0d errors",
        headers_seen, descs_seen, words_checked, rows_checked, checks, errors);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ingress";
    if (errors != 0) $error("TEST %0s FAIL: %0d errors", test_name, errors);
    else if (words_checked == 0) $error("TEST %0s FAIL: nothing was checked", test_name);
    else $display("TEST %0s PASS", test_name);
    $finish;
  end

  initial begin
    #50ms;
    $error("global timeout");
    $finish;
  end

endmodule

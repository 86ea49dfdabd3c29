// =============================================================================
// tb_dzg_polar_ingress.sv : polar ingress and channel banks against vectors
// =============================================================================

module tb_dzg_polar_ingress;

  import dzg_polar_pkg::*;

  localparam int DescFields = 11;
  localparam int MaxReports = 10;

  typedef struct {
    bit           last;
    bit           reset_before;
    logic [127:0] data;
  } beat_t;

  typedef struct {
    int bank;
    int err;
    int values[$];
  } load_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  logic                             hard_rst_n;
  logic                             soft_reset_request = 1'b0;
  logic                             s_axis_tvalid;
  logic                             s_axis_tready;
  logic        [             127:0] s_axis_tdata;
  logic                             s_axis_tlast;
  logic                             ingress_chmem_wr_valid;
  logic                             ingress_chmem_wr_bank;
  logic                             ingress_chmem_wr_half;
  logic        [       HBEAT_W-1:0] ingress_chmem_wr_beat;
  logic        [BEAT_LLRS*CH_W-1:0] ingress_chmem_wr_data;
  logic                             ingress_construct_desc_valid;
  logic                             construct_ingress_desc_ready;
  polar_desc_t                      ingress_construct_desc;
  logic                             ingress_sched_load_valid;
  logic                             ingress_sched_load_bank;
  logic        [         ERR_W-1:0] ingress_sched_load_err;
  logic                             sched_ingress_bank_free_valid;
  logic                             sched_ingress_bank_free_bank;
  logic                             ingress_regs_hdr_accepted;
  logic                             ingress_regs_in_packet;
  logic                             sched_chmem_rd_bank;
  logic        [         ROW_W-1:0] sched_chmem_rd_row;
  logic        [        P*CH_W-1:0] chmem_pe_rd_a;
  logic        [        P*CH_W-1:0] chmem_pe_rd_b;

  dzg_polar_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .hard_rst_n                   (hard_rst_n),
      .regs_all_soft_reset          (soft_reset_request),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tlast                 (s_axis_tlast),
      .ingress_chmem_wr_valid       (ingress_chmem_wr_valid),
      .ingress_chmem_wr_bank        (ingress_chmem_wr_bank),
      .ingress_chmem_wr_half        (ingress_chmem_wr_half),
      .ingress_chmem_wr_beat        (ingress_chmem_wr_beat),
      .ingress_chmem_wr_data        (ingress_chmem_wr_data),
      .ingress_construct_desc_valid (ingress_construct_desc_valid),
      .construct_ingress_desc_ready (construct_ingress_desc_ready),
      .ingress_construct_desc       (ingress_construct_desc),
      .ingress_sched_load_valid     (ingress_sched_load_valid),
      .ingress_sched_load_bank      (ingress_sched_load_bank),
      .ingress_sched_load_err       (ingress_sched_load_err),
      .sched_ingress_bank_free_valid(sched_ingress_bank_free_valid),
      .sched_ingress_bank_free_bank (sched_ingress_bank_free_bank),
      .ingress_regs_hdr_accepted    (ingress_regs_hdr_accepted),
      .ingress_regs_in_packet       (ingress_regs_in_packet)
  );

  dzg_polar_chmem u_chmem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingress_chmem_wr_valid(ingress_chmem_wr_valid),
      .ingress_chmem_wr_bank (ingress_chmem_wr_bank),
      .ingress_chmem_wr_half (ingress_chmem_wr_half),
      .ingress_chmem_wr_beat (ingress_chmem_wr_beat),
      .ingress_chmem_wr_data (ingress_chmem_wr_data),
      .sched_chmem_rd_bank   (sched_chmem_rd_bank),
      .sched_chmem_rd_row    (sched_chmem_rd_row),
      .chmem_pe_rd_a         (chmem_pe_rd_a),
      .chmem_pe_rd_b         (chmem_pe_rd_b)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Settings and results
  // ===========================================================================

  string       vector_dir = ".";
  int unsigned gap_percent = 20;
  int unsigned ready_percent = 70;
  int unsigned free_wait = 12;
  int unsigned watchdog = 200000;
  int          errors = 0;
  int          max_reports = MaxReports;
  int          descs_seen = 0;
  int          loads_seen = 0;
  int          contents_checked = 0;
  int          headers_counted = 0;
  int          soft_resets = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= max_reports) $error("%s", text);
  endfunction

  // ===========================================================================
  // Vectors
  // ===========================================================================

  beat_t beats           [$];
  int    desc_expected   [$] [DescFields];
  int    load_expected   [$];
  int    content_expected[$] [         $];

  function automatic bit read_vectors(input string path);
    int    handle;
    string kind;
    bit    reset_next;
    int    code;

    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    reset_next = 1'b0;
    while ($fscanf(
        handle, "%s", kind
    ) == 1) begin
      case (kind)
        "S": begin
          beat_t beat;
          int    last;
          code = $fscanf(handle, "%d %h", last, beat.data);
          beat.last = last[0];
          beat.reset_before = reset_next;
          reset_next = 1'b0;
          beats.push_back(beat);
        end
        "R": reset_next = 1'b1;
        "D": begin
          int fields[DescFields];
          foreach (fields[i]) code = $fscanf(handle, "%d", fields[i]);
          desc_expected.push_back(fields);
        end
        "L": begin
          int err;
          code = $fscanf(handle, "%d", err);
          load_expected.push_back(err);
        end
        "C": begin
          int count;
          int values[$];
          code = $fscanf(handle, "%d", count);
          for (int i = 0; i < count; i++) begin
            int value;
            code = $fscanf(handle, "%d", value);
            values.push_back(value);
          end
          content_expected.push_back(values);
        end
        default: begin
          $fclose(handle);
          return 1'b0;
        end
      endcase
    end
    $fclose(handle);
    return beats.size() != 0;
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The bench stands in for both synchronizers: the framing domain comes out
  // of reset ahead of the datapath, and the datapath reset lands a cycle after
  // the soft-reset request, as in the top level.
  int    epoch = 0;
  int    good_descs = 0;
  int    good_loads = 0;
  int    maps_busy = 0;
  int    loads_freed = 0;
  bit    in_reset;
  load_t pending            [$];
  bit    worker_busy = 1'b0;

  task automatic soft_reset(input beat_t next);
    @(negedge clk);
    soft_reset_request = 1'b1;
    in_reset = 1'b1;
    epoch++;
    soft_resets++;
    pending.delete();
    good_descs = 0;
    good_loads = 0;
    maps_busy = 0;
    loads_freed = 0;
    sched_ingress_bank_free_valid = 1'b0;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = next.data;
    s_axis_tlast = next.last;
    @(negedge clk);
    if (s_axis_tready) fail("tready high with a soft reset requested");
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (s_axis_tready) fail("tready high during soft reset");
    end
    // ready rises on the second edge after the release, so a beat can be taken
    // at the third
    soft_reset_request = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    if (s_axis_tready) fail("tready high one cycle after the reset release");
    s_axis_tvalid = 1'b0;
    @(negedge clk);
    if (!s_axis_tready) fail("tready low two cycles after the reset release");
    in_reset = 1'b0;
  endtask

  // ===========================================================================
  // Input stream
  // ===========================================================================

  int beats_sent = 0;
  bit started = 1'b0;

  task automatic wait_drain();
    int quiet;
    quiet = 0;
    while (quiet < 16) begin
      @(negedge clk);
      if (ingress_construct_desc_valid || pending.size() != 0 || worker_busy) quiet = 0;
      else quiet++;
    end
  endtask

  initial begin : source
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    wait (started);
    foreach (beats[i]) begin
      if (beats[i].reset_before) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
        wait_drain();
        soft_reset(beats[i]);
      end
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = {4{$urandom}};
        s_axis_tlast  = 1'($urandom);
      end
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beats[i].data;
      s_axis_tlast  = beats[i].last;
      while (!s_axis_tready) @(negedge clk);
      beats_sent++;
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  end

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  // Construct takes a descriptor only while a map buffer is free, which
  // bounds the jobs that hold a bank
  always @(negedge clk) begin
    if (!in_reset && (maps_busy < MAPS)) begin
      construct_ingress_desc_ready = ($urandom_range(99) < ready_percent);
    end else begin
      construct_ingress_desc_ready = 1'b0;
    end
    if (rst_n && ingress_construct_desc_valid && construct_ingress_desc_ready) begin
      polar_desc_t got;
      int          fields    [DescFields];
      int          want_bank;
      got = ingress_construct_desc;
      if (desc_expected.size() == 0) begin
        fail($sformatf("descriptor with tag %0d not expected", got.tag));
      end else begin
        fields    = desc_expected.pop_front();
        want_bank = (fields[1] == 0) ? (good_descs % 2) : 0;
        if ((int'(got.tag) != fields[0]) || (int'(got.err) != fields[1])
            || (int'(got.a) != fields[2]) || (int'(got.e) != fields[3])
            || (int'(got.k) != fields[4]) || (int'(got.n_log) != fields[5])
            || (int'(got.crc11) != fields[6]) || (int'(got.pc) != fields[7])
            || (int'(got.pc_wm) != fields[8]) || (int'(got.mode) != fields[9])
            || (int'(got.list_log) != fields[10]) || (int'(got.bank) != want_bank)
            || (got.map != '0)) begin
          fail($sformatf(
               "descriptor %0d: tag %0d err %0d a %0d e %0d k %0d n %0d crc11 %0d pc %0d wm %0d mode %0d list %0d bank %0d, expected %p bank %0d",
               descs_seen,
               got.tag,
               got.err,
               got.a,
               got.e,
               got.k,
               got.n_log,
               got.crc11,
               got.pc,
               got.pc_wm,
               got.mode,
               got.list_log,
               got.bank,
               fields,
               want_bank
               ));
        end
        if (fields[1] == 0) begin
          good_descs++;
          maps_busy++;
        end
        descs_seen++;
      end
    end
  end

  always @(posedge clk) begin
    if (ingress_regs_hdr_accepted) headers_counted++;
  end

  // ===========================================================================
  // Load reports and bank frees
  // ===========================================================================

  always @(negedge clk) begin
    if (rst_n && ingress_sched_load_valid) begin
      load_t load;
      load.values.delete();
      load.bank = int'(ingress_sched_load_bank);
      load.err  = int'(ingress_sched_load_err);
      if (load_expected.size() == 0) begin
        fail("load report not expected");
      end else begin
        int want;
        want = load_expected.pop_front();
        if ((load.err != want) || (load.bank != good_loads % 2)) begin
          fail($sformatf(
               "load %0d: bank %0d err %0d, expected bank %0d err %0d",
               loads_seen,
               load.bank,
               load.err,
               good_loads % 2,
               want
               ));
        end
        if ((want == ERR_NONE) || (want == ERR_LONG)) begin
          if (content_expected.size() == 0) fail("no expected contents");
          else load.values = content_expected.pop_front();
        end
      end
      good_loads++;
      loads_seen++;
      pending.push_back(load);
    end
  end

  // Reads every row of a loaded bank through the read port, then frees it
  task automatic check_bank(input load_t load);
    int size;
    int rows;
    size = load.values.size();
    rows = (size / 2 > P) ? size / 2 / P : 1;
    for (int row = 0; row <= rows; row++) begin
      @(negedge clk);
      if (row > 0) begin
        for (int lane = 0; lane < P; lane++) begin
          int index;
          int got_a;
          int got_b;
          index = (row - 1) * P + lane;
          got_a = int'($signed(chmem_pe_rd_a[lane*CH_W+:CH_W]));
          got_b = int'($signed(chmem_pe_rd_b[lane*CH_W+:CH_W]));
          if ((index < size / 2) && (got_a != load.values[index])) begin
            fail($sformatf(
                 "bank %0d LLR %0d: %0d, expected %0d", load.bank, index, got_a, load.values[index]
                 ));
          end
          if ((index < size / 2) && (got_b != load.values[index+size/2])) begin
            fail($sformatf(
                 "bank %0d LLR %0d: %0d, expected %0d",
                 load.bank,
                 index + size / 2,
                 got_b,
                 load.values[index+size/2]
                 ));
          end
        end
      end
      sched_chmem_rd_bank = 1'(load.bank);
      sched_chmem_rd_row  = ROW_W'(row);
    end
    contents_checked++;
  endtask

  initial begin : sched_model
    sched_ingress_bank_free_valid = 1'b0;
    sched_ingress_bank_free_bank  = 1'b0;
    sched_chmem_rd_bank           = 1'b0;
    sched_chmem_rd_row            = '0;
    forever begin
      load_t load;
      int    start;
      @(negedge clk);
      sched_ingress_bank_free_valid = 1'b0;
      if (pending.size() != 0 && !in_reset && (good_descs > loads_freed)) begin
        worker_busy = 1'b1;
        start       = epoch;
        load        = pending.pop_front();
        repeat ($urandom_range(free_wait)) @(negedge clk);
        if (load.values.size() != 0) check_bank(load);
        if (start == epoch) begin
          @(negedge clk);
          sched_ingress_bank_free_valid = 1'b1;
          sched_ingress_bank_free_bank  = 1'(load.bank);
          maps_busy--;
          loads_freed++;
        end
        worker_busy = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin : run
    void'($value$plusargs("VECDIR=%s", vector_dir));
    void'($value$plusargs("GAP=%d", gap_percent));
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("FREE_WAIT=%d", free_wait));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("MAX_REPORTS=%d", max_reports));
    if (!read_vectors({vector_dir, "/vectors.txt"})) begin
      $fatal(1, "cannot read %s/vectors.txt", vector_dir);
    end
    $display("TB %0d beats, %0d descriptors, %0d loads, %0d bank checks, P %0d, N_MAX %0d",
             beats.size(), desc_expected.size(), load_expected.size(), content_expected.size(), P,
             N_MAX);

    hard_rst_n = 1'b0;
    rst_n      = 1'b0;
    in_reset   = 1'b1;
    repeat (3) @(negedge clk);
    hard_rst_n = 1'b1;
    repeat (2) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    started  = 1'b1;

    fork
      begin
        wait (beats_sent == beats.size());
        wait_drain();
      end
      begin
        repeat (watchdog) @(negedge clk);
        fail("watchdog: the stream or the queues stopped");
      end
    join_any
    disable fork;

    if (desc_expected.size() != 0) fail($sformatf("%0d descriptors missing", desc_expected.size()));
    if (load_expected.size() != 0)
      fail($sformatf("%0d load reports missing", load_expected.size()));
    if (headers_counted != descs_seen) begin
      fail($sformatf("%0d header pulses for %0d descriptors", headers_counted, descs_seen));
    end
    if (ingress_regs_in_packet) fail("input still in a packet at the end");
    $display("TB %0d descriptors, %0d loads, %0d bank checks, %0d soft resets, %0d errors",
             descs_seen, loads_seen, contents_checked, soft_resets, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule

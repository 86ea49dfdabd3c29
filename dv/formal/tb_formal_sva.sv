// =============================================================================
// tb_formal_sva.sv : formal harness properties under random stimulus
// =============================================================================

/* verilator lint_off DECLFILENAME */
module tb;
  /* verilator lint_on DECLFILENAME */
  import dzg_pkg::*;
  import dzg_formal_pkg::*;

  // ===========================================================================
  // Clock and run length
  // ===========================================================================

  localparam int ADDR_JOBS = 40;
  localparam int ADDR_TIMEOUT = 4000;
  localparam int ORDER_RUNS = 12;
  localparam int ORDER_CYCLES = 6000;
  localparam int ORDER_DRAIN = 4000;
  localparam int ORDER_BOUND = 500;

  logic clk;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Legal job draw
  // ===========================================================================

  typedef struct {
    logic [2:0]       k_sel;
    logic [QPP_W-1:0] f1;
    logic [QPP_W-1:0] f2;
  } job_draw_t;

  function automatic job_draw_t draw_job(input logic [K_CHOICES-1:0] allowed);
    job_draw_t job;
    int        k;
    do job.k_sel = 3'($urandom_range(K_CHOICES - 1)); while (!allowed[job.k_sel]);
    k = K_TABLE[job.k_sel];
    do begin
      job.f1 = QPP_W'($urandom_range(k - 1));
      job.f2 = QPP_W'($urandom_range(k - 1));
    end while (!qpp_pair_legal(
        k, int'(job.f1), int'(job.f2)
    ));
    return job;
  endfunction

  // ===========================================================================
  // Addressing harnesses: K = 40 to 64, and K = 128 with four workers busy
  // ===========================================================================

  localparam logic [K_CHOICES-1:0] SMALL_K = 5'b01111;
  localparam logic [K_CHOICES-1:0] FULL_K = 5'b10000;

  logic             addr_rst_n     [2];
  logic [      2:0] addr_k_sel     [2];
  logic [QPP_W-1:0] addr_f1        [2];
  logic [QPP_W-1:0] addr_f2        [2];
  logic             addr_first_code[2];
  logic             addr_start_go  [2];
  logic             addr_pre_go    [2];
  logic             addr_done      [2];
  int               addr_go_percent[2];

  dzg_addr_formal #(
      .HALVES   (4),
      .K_ALLOWED(SMALL_K)
  ) u_addr_small (
      .clk            (clk),
      .rst_n          (addr_rst_n[0]),
      .free_k_sel     (addr_k_sel[0]),
      .free_f1        (addr_f1[0]),
      .free_f2        (addr_f2[0]),
      .free_first_code(addr_first_code[0]),
      .free_start_go  (addr_start_go[0]),
      .free_pre_go    (addr_pre_go[0]),
      .drv_done       (addr_done[0])
  );

  dzg_addr_formal #(
      .HALVES   (3),
      .K_ALLOWED(FULL_K)
  ) u_addr_full (
      .clk            (clk),
      .rst_n          (addr_rst_n[1]),
      .free_k_sel     (addr_k_sel[1]),
      .free_f1        (addr_f1[1]),
      .free_f2        (addr_f2[1]),
      .free_first_code(addr_first_code[1]),
      .free_start_go  (addr_start_go[1]),
      .free_pre_go    (addr_pre_go[1]),
      .drv_done       (addr_done[1])
  );

  // go inputs toggle at random, busier in some jobs than in others
  always @(negedge clk) begin
    for (int h = 0; h < 2; h++) begin
      addr_start_go[h] <= $urandom_range(99) < 30;
      addr_pre_go[h]   <= $urandom_range(99) < addr_go_percent[h];
    end
  end

  task automatic run_addr_job(input int h, input job_draw_t job, input logic first_code,
                              input int go_percent);
    int cycles;
    addr_rst_n[h]      = 1'b0;
    addr_k_sel[h]      = job.k_sel;
    addr_f1[h]         = job.f1;
    addr_f2[h]         = job.f2;
    addr_first_code[h] = first_code;
    addr_go_percent[h] = go_percent;
    repeat (3) @(posedge clk);
    @(negedge clk) addr_rst_n[h] = 1'b1;
    cycles = 0;
    while (!addr_done[h] && (cycles < ADDR_TIMEOUT)) begin
      @(posedge clk);
      cycles++;
    end
    if (!addr_done[h]) begin
      $error("addressing harness %0d: K = %0d f1 = %0d f2 = %0d did not finish in %0d cycles", h,
             K_TABLE[job.k_sel], job.f1, job.f2, ADDR_TIMEOUT);
      errors++;
    end
  endtask

  task automatic run_addr(input int h, input logic [K_CHOICES-1:0] allowed, input int jobs);
    for (int n = 0; n < jobs; n++) begin
      run_addr_job(h, draw_job(allowed), 1'($urandom_range(1)), ($urandom_range(1
                   ) == 1) ? 100 : 40);
    end
  endtask

  // every legal pair of every allowed K, both first codes, announcements at once
  task automatic run_addr_all(input int h, input logic [K_CHOICES-1:0] allowed);
    job_draw_t job;
    int        jobs;
    jobs = 0;
    for (int c = 0; c < K_CHOICES; c++) begin
      if (!allowed[c]) continue;
      job.k_sel = 3'(c);
      for (int f1 = 0; f1 < K_TABLE[c]; f1++) begin
        for (int f2 = 0; f2 < K_TABLE[c]; f2++) begin
          if (!qpp_pair_legal(K_TABLE[c], f1, f2)) continue;
          job.f1 = QPP_W'(f1);
          job.f2 = QPP_W'(f2);
          for (int code = 0; code < 2; code++) begin
            run_addr_job(h, job, 1'(code), 100);
            jobs++;
          end
        end
      end
    end
    $display("addressing harness %0d: %0d jobs, every legal pair", h, jobs);
  endtask

  // ===========================================================================
  // Order harness
  // ===========================================================================

  logic                   order_rst_n;
  logic                   order_desc_valid;
  desc_t                  order_desc;
  logic                   order_qpp_done;
  logic                   order_tail_done;
  logic      [    NW-1:0] order_hard_valid;
  logic                   order_crc_verdict;
  logic                   order_crc_pass;
  logic      [    NW-1:0] order_agree;
  logic                   order_wr_valid;
  logic      [GROUPS-1:0] order_wr_group_en;
  logic      [ ROW_W-1:0] order_wr_row;
  ext_word_t [    NW-1:0] order_wr_data;
  logic                   order_tready;
  logic                   order_tvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      63:0] order_tdata;
  logic                   order_tlast;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   order_tuser;
  logic                   order_live;
  logic                   order_sb_empty;
  logic                   order_feed;
  int                     order_desc_percent;
  int                     order_ready_percent;
  int                     order_error_percent;
  int                     order_statuses;

  dzg_order_formal #(
      .PROGRESS_BOUND(ORDER_BOUND),
      .MAX_ITER_TOP  (2)
  ) u_order (
      .clk             (clk),
      .rst_n           (order_rst_n),
      .free_desc_valid (order_desc_valid),
      .free_desc       (order_desc),
      .free_qpp_done   (order_qpp_done),
      .free_tail_done  (order_tail_done),
      .free_hard_valid (order_hard_valid),
      .free_crc_verdict(order_crc_verdict),
      .free_crc_pass   (order_crc_pass),
      .free_agree      (order_agree),
      .free_wr_valid   (order_wr_valid),
      .free_wr_group_en(order_wr_group_en),
      .free_wr_row     (order_wr_row),
      .free_wr_data    (order_wr_data),
      .free_tready     (order_tready),
      .m_axis_tvalid   (order_tvalid),
      .m_axis_tdata    (order_tdata),
      .m_axis_tlast    (order_tlast),
      .m_axis_tuser    (order_tuser),
      .sb_empty        (order_sb_empty)
  );

  function automatic desc_t draw_desc();
    desc_t desc;
    desc          = '0;
    desc.tag      = TAG_W'($urandom);
    desc.f1       = QPP_W'($urandom);
    desc.f2       = QPP_W'($urandom);
    desc.crc_poly = CRC_W'($urandom);
    desc.llr_half = 1'($urandom_range(1));
    desc.alg      = alg_e'($urandom_range(1));
    if ($urandom_range(99) < order_error_percent) begin
      desc.err      = err_e'($urandom_range(int'(ERR_LONG), int'(ERR_K)));
      desc.k        = K_FIELD_W'($urandom);
      desc.fill     = FILL_W'($urandom);
      desc.max_iter = ITER_W'($urandom);
      desc.crc_sel  = crc_sel_e'($urandom_range(3));
    end else begin
      desc.err = ERR_NONE;
      desc.k = ($urandom_range(1) == 1) ? K_FIELD_W'(128) : K_FIELD_W'(40);
      desc.fill =
          FILL_W'($urandom_range(int'(desc.k) - 1 < FILL_MAX ? int'(desc.k) - 1 : FILL_MAX));
      desc.max_iter = ITER_W'($urandom_range(2, 1));
      desc.crc_sel = crc_sel_e'($urandom_range(2));
      desc.stop_mode = (desc.crc_sel == CRC_SEL_NONE) ?
          (($urandom_range(1) == 1) ? STOP_AGREE : STOP_OFF) : stop_mode_e'($urandom_range(3));
    end
    return desc;
  endfunction

  // a descriptor is held until it is taken
  always @(negedge clk) begin
    if (!order_live) begin
      order_desc_valid <= 1'b0;
    end else if (!order_desc_valid || u_order.iterctl_ingress_desc_ready) begin
      order_desc_valid <= order_feed && ($urandom_range(99) < order_desc_percent);
      order_desc       <= draw_desc();
    end
    order_qpp_done    <= $urandom_range(99) < 5;
    order_tail_done   <= $urandom_range(99) < 20;
    order_hard_valid  <= NW'($urandom);
    order_crc_verdict <= $urandom_range(99) < 2;
    order_crc_pass    <= $urandom_range(99) < 30;
    order_agree       <= ($urandom_range(99) < 90) ? '1 : NW'($urandom);
    order_wr_valid    <= 1'($urandom_range(1));
    order_wr_group_en <= GROUPS'($urandom);
    order_wr_row      <= ROW_W'($urandom_range(127));
    order_wr_data     <= {NW{EXT_WORD_W'($urandom)}};
    order_tready      <= $urandom_range(99) < order_ready_percent;
  end

  int order_stall_max;

  always @(posedge clk) begin
    if (order_live && order_tvalid && order_tready && order_tuser) begin
      order_statuses <= order_statuses + 1;
    end
    if (order_live && (int'(u_order.stall_cycles) > order_stall_max)) begin
      order_stall_max <= int'(u_order.stall_cycles);
    end
  end

  task automatic run_order(input int runs);
    int cycles;
    for (int n = 0; n < runs; n++) begin
      order_rst_n         = 1'b0;
      order_live          = 1'b0;
      order_feed          = 1'b0;
      order_desc_percent  = 10 + 20 * (n % 4);
      order_ready_percent = (n % 3 == 0) ? 100 : 30 + 10 * (n % 5);
      order_error_percent = 20 + 15 * (n % 4);
      void'($value$plusargs("ORDER_ERROR_PERCENT=%d", order_error_percent));
      repeat (3) @(posedge clk);
      @(negedge clk) order_rst_n = 1'b1;
      order_live = 1'b1;
      order_feed = 1'b1;
      repeat (ORDER_CYCLES) @(posedge clk);
      order_feed = 1'b0;
      cycles = 0;
      while ((!order_sb_empty || order_desc_valid) && (cycles < ORDER_DRAIN)) begin
        @(posedge clk);
        cycles++;
      end
      if (!order_sb_empty) begin
        $error("order harness run %0d: jobs still pending after %0d cycles", n, ORDER_DRAIN);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    for (int h = 0; h < 2; h++) begin
      addr_rst_n[h]      = 1'b0;
      addr_k_sel[h]      = '0;
      addr_f1[h]         = '0;
      addr_f2[h]         = '0;
      addr_first_code[h] = 1'b0;
      addr_go_percent[h] = 100;
    end

    errors          = 0;
    order_rst_n     = 1'b0;
    order_live      = 1'b0;
    order_feed      = 1'b0;
    order_statuses  = 0;
    order_stall_max = 0;

    if ($test$plusargs("ADDR_EXHAUSTIVE")) begin
      fork
        run_addr_all(0, SMALL_K);
        run_addr_all(1, FULL_K);
      join
    end else begin
      fork
        run_addr(0, SMALL_K, ADDR_JOBS);
        run_addr(1, FULL_K, ADDR_JOBS / 2);
        run_order(ORDER_RUNS);
      join
      $display("order harness: %0d status beats, longest stall %0d cycles", order_statuses,
               order_stall_max);
      if (order_statuses < ORDER_RUNS) begin
        $error("order harness: too few status beats");
        errors++;
      end
    end

    errors += u_addr_small.sva_failures + u_addr_full.sva_failures + u_order.sva_failures;
    if (errors == 0) $display("PASS tb_formal_sva");
    else $fatal(1, "FAIL tb_formal_sva: %0d errors", errors);
    $finish;
  end

endmodule

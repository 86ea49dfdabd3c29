// =============================================================================
// tb_dzg_polar_egress.sv : polar egress unit testbench
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME

  import dzg_polar_pkg::*;

  // ===========================================================================
  // Clock, resets and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic hard_rst_n = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;

  always #1302ps clk = ~clk;

  logic                         sched_egress_token_valid = 1'b0;
  logic                         egress_sched_token_ready;
  polar_token_t                 sched_egress_token = '0;
  logic                         egress_sched_tbuf_free_valid;
  logic          [  TBUF_W-1:0] egress_sched_tbuf_free_index;
  logic                         list_egress_tb_wr_valid = 1'b0;
  logic          [  TBUF_W-1:0] list_egress_tb_wr_buf = '0;
  logic          [     K_W-1:0] list_egress_tb_wr_row = '0;
  logic          [TB_ROW_W-1:0] list_egress_tb_wr_data = '0;
  logic                         list_egress_result_valid = 1'b0;
  logic          [  TBUF_W-1:0] list_egress_result_buf = '0;
  polar_result_t                list_egress_result = '0;
  logic                         m_axis_tvalid;
  logic                         m_axis_tready = 1'b0;
  logic          [        63:0] m_axis_tdata;
  logic                         m_axis_tlast;
  logic                         m_axis_tuser;
  logic                         egress_regs_status_valid;
  polar_status_t                egress_regs_status;
  logic                         egress_regs_out_packet;

  dzg_polar_egress u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .hard_rst_n                  (hard_rst_n),
      .regs_all_soft_reset         (soft_reset),
      .sched_egress_token_valid    (sched_egress_token_valid),
      .egress_sched_token_ready    (egress_sched_token_ready),
      .sched_egress_token          (sched_egress_token),
      .egress_sched_tbuf_free_valid(egress_sched_tbuf_free_valid),
      .egress_sched_tbuf_free_index(egress_sched_tbuf_free_index),
      .list_egress_tb_wr_valid     (list_egress_tb_wr_valid),
      .list_egress_tb_wr_buf       (list_egress_tb_wr_buf),
      .list_egress_tb_wr_row       (list_egress_tb_wr_row),
      .list_egress_tb_wr_data      (list_egress_tb_wr_data),
      .list_egress_result_valid    (list_egress_result_valid),
      .list_egress_result_buf      (list_egress_result_buf),
      .list_egress_result          (list_egress_result),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .m_axis_tuser                (m_axis_tuser),
      .egress_regs_status_valid    (egress_regs_status_valid),
      .egress_regs_status          (egress_regs_status),
      .egress_regs_out_packet      (egress_regs_out_packet)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================

  int unsigned jobs_per_phase = 40;
  int unsigned phases = 4;
  int unsigned ready_pct = 70;
  int unsigned status_only_pct = 20;
  int unsigned row_gap_pct = 30;
  int unsigned soft_pct = 60;
  int unsigned small_a_pct = 50;
  int unsigned watchdog = 400000;
  int unsigned errors = 0;
  string       test_name = "egress";

  function automatic void report_error(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Expected beats
  // ===========================================================================

  typedef struct {
    logic        last;
    logic [63:0] data;
    logic [15:0] tag;
  } beat_t;

  beat_t       expect_queue     [$];
  int unsigned beats_seen = 0;
  int unsigned status_seen = 0;
  int unsigned aborted_seen = 0;
  int unsigned decoded_jobs = 0;
  int unsigned soft_resets = 0;

  always @(posedge clk) begin
    m_axis_tready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (hard_rst_n && m_axis_tvalid && m_axis_tready) begin
      beats_seen++;
      if (m_axis_tuser) status_seen++;
      if (m_axis_tuser && m_axis_tdata[17]) aborted_seen++;
      if (expect_queue.size() == 0) begin
        report_error($sformatf("unexpected beat %016h last %0b", m_axis_tdata, m_axis_tlast));
      end else begin
        if ((m_axis_tdata !== expect_queue[0].data) || (m_axis_tlast !== expect_queue[0].last) ||
            (m_axis_tuser !== expect_queue[0].last)) begin
          report_error($sformatf(
                       "beat %016h last %0b, expected %016h last %0b (tag %h)",
                       m_axis_tdata,
                       m_axis_tlast,
                       expect_queue[0].data,
                       expect_queue[0].last,
                       expect_queue[0].tag
                       ));
        end
        void'(expect_queue.pop_front());
      end
    end
  end

  // ===========================================================================
  // Sched and list model
  // ===========================================================================

  logic        [TBUFS-1:0] tbuf_busy = '0;
  int unsigned             tbuf_next = 0;
  int unsigned             tag_next = 0;

  always @(posedge clk) begin
    if (rst_n && egress_sched_tbuf_free_valid) begin
      if (!tbuf_busy[egress_sched_tbuf_free_index]) begin
        report_error($sformatf("free of idle traceback buffer %0d", egress_sched_tbuf_free_index));
      end
      tbuf_busy[egress_sched_tbuf_free_index] <= 1'b0;
    end
  end

  task automatic push_token(input polar_token_t token);
    sched_egress_token_valid <= 1'b1;
    sched_egress_token       <= token;
    do @(posedge clk); while (!egress_sched_token_ready);
    sched_egress_token_valid <= 1'b0;
  endtask

  task automatic status_only_job();
    polar_token_t  token;
    polar_status_t status;
    token      = '0;
    token.tag  = 16'(tag_next++);
    token.err  = ERR_W'($urandom_range(1, 6));
    token.a    = A_W'($urandom());
    status     = '0;
    status.tag = token.tag;
    status.err = token.err;
    expect_queue.push_back('{last: 1'b1, data: 64'(status), tag: token.tag});
    push_token(token);
  endtask

  task automatic decoded_job();
    polar_token_t                   token;
    polar_result_t                  result;
    polar_status_t                  status;
    polar_tb_entry_t                entry;
    logic            [TB_ROW_W-1:0] rows         [];
    logic            [      1023:0] payload;
    int                             a;
    int                             k;
    int                             slot;
    int                             list_log_max;

    a = ($urandom_range(99) < small_a_pct) ? $urandom_range(A_MIN, 140) :
        $urandom_range(A_MIN, A_MAX);
    k = a + ((a <= A_CRC6_MAX) ? 6 : 11);
    list_log_max = (L_MAX >= 8) ? 3 : $clog2(L_MAX);

    while (tbuf_busy[tbuf_next]) @(posedge clk);
    tbuf_busy[tbuf_next] <= 1'b1;

    token          = '0;
    token.tag      = 16'(tag_next++);
    token.err      = ERR_NONE;
    token.a        = A_W'(a);
    token.k        = K_W'(k);
    token.list_log = LLOG_W'($urandom_range(list_log_max));
    token.tbuf     = TBUF_W'(tbuf_next);
    tbuf_next      = (tbuf_next + 1) % TBUFS;
    push_token(token);

    // rows in increasing order, one per information leaf
    rows = new[k];
    for (int row = 0; row < k; row++) begin
      while ($urandom_range(99) < row_gap_pct) @(posedge clk);
      rows[row] = TB_ROW_W'({$urandom(), $urandom()});
      list_egress_tb_wr_valid <= 1'b1;
      list_egress_tb_wr_buf   <= token.tbuf;
      list_egress_tb_wr_row   <= K_W'(row);
      list_egress_tb_wr_data  <= rows[row];
      @(posedge clk);
      list_egress_tb_wr_valid <= 1'b0;
    end
    repeat ($urandom_range(0, 4)) @(posedge clk);

    result          = '0;
    result.slot     = SLOT_W'($urandom());
    result.crc_pass = 1'($urandom());
    result.metric   = PM_W'($urandom());
    result.rank     = SLOT_W'($urandom());

    // expected payload from the same rows
    payload         = '0;
    slot            = int'(result.slot);
    for (int row = k - 1; row >= 0; row--) begin
      entry = polar_tb_entry_t'(rows[row][slot*TB_ENTRY_W+:TB_ENTRY_W]);
      if (row < a) payload[row] = entry.bit_value;
      slot = int'(entry.parent);
    end
    for (int beat = 0; beat < (a + 63) / 64; beat++) begin
      expect_queue.push_back('{last: 1'b0, data: payload[beat*64+:64], tag: token.tag});
    end
    status          = '0;
    status.tag      = token.tag;
    status.crc_pass = result.crc_pass;
    status.rank     = 3'(result.rank);
    status.list     = 4'(1 << token.list_log);
    status.metric   = 24'(result.metric);
    expect_queue.push_back('{last: 1'b1, data: 64'(status), tag: token.tag});

    list_egress_result_valid <= 1'b1;
    list_egress_result_buf   <= token.tbuf;
    list_egress_result       <= result;
    @(posedge clk);
    list_egress_result_valid <= 1'b0;
    decoded_jobs++;
  endtask

  task automatic run_jobs(input int unsigned count);
    for (int unsigned j = 0; j < count; j++) begin
      if ($urandom_range(99) < status_only_pct) status_only_job();
      else decoded_job();
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    while (expect_queue.size() != 0) @(posedge clk);
  endtask

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  // The request rises at an edge and the datapath reset falls just after the
  // next one. A beat held at the request stays until taken, and a packet
  // left open is closed by an aborted status beat.
  task automatic request_soft_reset();
    beat_t         held  [$];
    polar_status_t close;
    logic          open;
    @(posedge clk);
    soft_reset <= 1'b1;
    sched_egress_token_valid <= 1'b0;
    list_egress_tb_wr_valid <= 1'b0;
    list_egress_result_valid <= 1'b0;
    #1ps;
    open = egress_regs_out_packet;
    if (m_axis_tvalid) begin
      if (expect_queue.size() == 0) report_error("beat held at soft reset with none expected");
      else held.push_back(expect_queue[0]);
    end
    if (open && !(m_axis_tvalid && m_axis_tlast)) begin
      close         = '0;
      close.tag     = expect_queue[0].tag;
      close.aborted = 1'b1;
      close.err     = ERR_ABORTED;
      held.push_back('{last: 1'b1, data: 64'(close), tag: close.tag});
    end
    expect_queue = held;
    soft_resets++;
    @(posedge clk);
    rst_n <= 1'b0;
    tbuf_busy <= '0;
    tbuf_next = 0;
    repeat ($urandom_range(2, 20)) @(posedge clk);
    soft_reset <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("JOBS=%d", jobs_per_phase));
    void'($value$plusargs("PHASES=%d", phases));
    void'($value$plusargs("READY=%d", ready_pct));
    void'($value$plusargs("STATUS_ONLY=%d", status_only_pct));
    void'($value$plusargs("ROW_GAP=%d", row_gap_pct));
    void'($value$plusargs("SOFT=%d", soft_pct));
    void'($value$plusargs("SMALL_A=%d", small_a_pct));

    repeat (4) @(posedge clk);
    hard_rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned phase = 0; phase < phases; phase++) begin
      if ($urandom_range(99) < soft_pct) begin
        fork
          run_jobs(jobs_per_phase);
          begin
            // random time, held payload beat, held status beat, or an open
            // packet with the last payload beat just taken
            case ($urandom_range(
                3
            ))
              0: repeat ($urandom_range(50, 40 * jobs_per_phase)) @(posedge clk);
              1: do @(posedge clk); while (!(m_axis_tvalid && !m_axis_tuser));
              2: do @(posedge clk); while (!(m_axis_tvalid && m_axis_tuser));
              default: begin
                do @(posedge clk); while (!(m_axis_tvalid && !m_axis_tuser && m_axis_tready));
              end
            endcase
          end
        join_any
        disable fork;
        request_soft_reset();
      end else begin
        run_jobs(jobs_per_phase);
      end
      while (expect_queue.size() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
      if (m_axis_tvalid) report_error("beat presented after the expected beats");
    end

    $display(
        "TB egress (L_MAX %0d): %0d beats, %0d status beats, %0d aborted, %0d decoded jobs, %0d soft resets",
        L_MAX, beats_seen, status_seen, aborted_seen, decoded_jobs, soft_resets);
    if (decoded_jobs == 0) report_error("no job decoded");
    if (errors != 0) begin
      $display("TEST %s FAIL: %0d errors", test_name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $display("TEST %s FAIL: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule

// =============================================================================
// dzg_polar_ingress_checker.sv : polar input stream, descriptors and loads
// =============================================================================

module dzg_polar_ingress_checker
  import dzg_polar_pkg::*;
#(
    parameter int POS_W        = NMAX_LOG,
    parameter int USERS_W      = 4,
    parameter int DESC_COUNT_W = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           hard_rst_n,
    input logic                           regs_all_soft_reset,
    input logic                           s_axis_tvalid,
    input logic                           s_axis_tready,
    input logic                           s_axis_tlast,
    input logic                           ingress_chmem_wr_valid,
    input logic                           ingress_chmem_wr_bank,
    input logic                           ingress_chmem_wr_half,
    input logic        [     HBEAT_W-1:0] ingress_chmem_wr_beat,
    input logic                           ingress_construct_desc_valid,
    input logic                           construct_ingress_desc_ready,
    input polar_desc_t                    ingress_construct_desc,
    input logic                           ingress_sched_load_valid,
    input logic                           ingress_sched_load_bank,
    input logic        [       ERR_W-1:0] ingress_sched_load_err,
    input logic                           sched_ingress_bank_free_valid,
    input logic                           sched_ingress_bank_free_bank,
    input logic                           ingress_regs_hdr_accepted,
    input logic                           hdr_take,
    input logic                           hdr_good,
    input logic                           in_packet_q,
    input logic                           job_good_q,
    input logic        [DESC_COUNT_W-1:0] desc_count_q,
    input logic        [DESC_COUNT_W-1:0] desc_reserved_q,
    input logic        [     USERS_W-1:0] bank_users_q                 [BANKS],
    input logic        [       POS_W-1:0] job_offset_mask_q
);

  localparam int USERS_MAX = (1 << USERS_W) - 1;
  localparam int HELD_W = 8;
  localparam int COUNT_W = 32;
  localparam int REPORT_LAG = 3;

  // Checks start one cycle after the reset release, so that they do not
  // sample rst_n, which the design uses asynchronously. A random start state
  // is not checked before the first reset.
  logic       checks_on;
  logic       stream_on;
  logic [1:0] ready_age_q;
  bit         reset_seen;
  logic       checks_live;
  logic       stream_live;

  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = checks_on && reset_seen;
  assign stream_live = stream_on && reset_seen;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      stream_on <= 1'b0;
    end else begin
      stream_on <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on   <= 1'b0;
      ready_age_q <= '0;
    end else begin
      checks_on <= 1'b1;
      if (ready_age_q != 2'd2) ready_age_q <= ready_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Input stream
  // ===========================================================================

  // Flops that start in reset without an edge on it keep their start value
  // until the first clock edge, so the first edge is not checked
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_ready_after_reset :
  assert property (@(posedge clk) clocked && reset_seen && s_axis_tready |-> (ready_age_q == 2'd2))
  else $error("polar ingress: tready high within two cycles of the datapath reset release");

  // The soft-reset request, a hard-reset flop, closes the port a cycle before
  // the datapath reset lands and holds it closed across the cycle in which it
  // lands, so the framing and the header pulse never sample the datapath then
  a_ready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!stream_live) regs_all_soft_reset |-> !s_axis_tready)
  else $error("polar ingress: tready high while a soft reset is requested");

  a_closed_before_clear :
  assert property (@(posedge clk) disable iff (!stream_live || !clocked)
      $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset)
  else $error("polar ingress: datapath reset fell without the port closed the cycle before");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!stream_live) !$isunknown(s_axis_tready))
  else $error("polar ingress: tready unknown");

  a_header_room :
  assert property (@(posedge clk) disable iff (!checks_live)
      hdr_take |-> (int'(desc_reserved_q) < DESC_DEPTH))
  else $error("polar ingress: header taken with every descriptor entry claimed");

  a_header_pulse :
  assert property (@(posedge clk) disable iff (!checks_live) hdr_take |=> ingress_regs_hdr_accepted)
  else $error("polar ingress: header taken without a JOBS_IN pulse");

  a_take_is_header :
  assert property (@(posedge clk) disable iff (!checks_live)
      hdr_take == (s_axis_tvalid && s_axis_tready && !in_packet_q))
  else $error("polar ingress: header take out of frame");

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  a_desc_bound :
  assert property (@(posedge clk) disable iff (!checks_live)
      (int'(desc_reserved_q) <= DESC_DEPTH) && (desc_count_q <= desc_reserved_q))
  else $error("polar ingress: descriptor queue over its depth");

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid && !construct_ingress_desc_ready |=>
      ingress_construct_desc_valid && $stable(
      ingress_construct_desc
  ))
  else $error("polar ingress: descriptor changed while stalled");

  a_desc_known :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_construct_desc_valid |-> !$isunknown(
      ingress_construct_desc
  ))
  else $error("polar ingress: descriptor holds unknown bits");

  // Good jobs take the banks in turn from bank 0 after every reset, and a
  // rejected job names no bank and no parameter
  logic good_desc_bank_q;
  logic desc_pop;

  assign desc_pop = ingress_construct_desc_valid && construct_ingress_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_desc_bank_q <= 1'b0;
    end else if (desc_pop && (ingress_construct_desc.err == ERR_NONE)) begin
      good_desc_bank_q <= !good_desc_bank_q;
    end
  end

  a_desc_bank :
  assert property (@(posedge clk) disable iff (!checks_live)
      desc_pop && (ingress_construct_desc.err == ERR_NONE) |->
      (ingress_construct_desc.bank == good_desc_bank_q) && (ingress_construct_desc.map == '0))
  else $error("polar ingress: descriptor bank out of turn");

  a_desc_rejected :
  assert property (@(posedge clk) disable iff (!checks_live)
      desc_pop && (ingress_construct_desc.err != ERR_NONE) |->
      (int'(ingress_construct_desc.err) <= int'(ERR_RESERVED))
      && ({ingress_construct_desc.a, ingress_construct_desc.e, ingress_construct_desc.k,
           ingress_construct_desc.n_log, ingress_construct_desc.bank} == '0))
  else $error("polar ingress: rejected descriptor with parameters");

  a_desc_size :
  assert property (@(posedge clk) disable iff (!checks_live)
      desc_pop && (ingress_construct_desc.err == ERR_NONE) |->
      (int'(ingress_construct_desc.n_log) >= N_MIN_LOG)
      && (int'(ingress_construct_desc.n_log) <= NMAX_LOG)
      && (ingress_construct_desc.mode != 2'd3))
  else $error("polar ingress: code size out of the build");

  // ===========================================================================
  // Load reports
  // ===========================================================================

  // Every good header gets one report, at the latest REPORT_LAG cycles after
  // the tlast of its job, in job order, with banks taken in turn
  logic [   COUNT_W-1:0] goods_q;
  logic [   COUNT_W-1:0] reports_q;
  logic [   COUNT_W-1:0] reports_now;
  logic [   COUNT_W-1:0] due_q         [REPORT_LAG];
  logic [REPORT_LAG-1:0] due_valid_q;
  logic                  report_bank_q;
  logic                  good_last;

  assign good_last   = s_axis_tvalid && s_axis_tready && s_axis_tlast
                     && (hdr_good || (in_packet_q && job_good_q));
  assign reports_now = reports_q + COUNT_W'(ingress_sched_load_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goods_q       <= '0;
      reports_q     <= '0;
      due_valid_q   <= '0;
      report_bank_q <= 1'b0;
    end else begin
      goods_q     <= goods_q + COUNT_W'(hdr_good);
      reports_q   <= reports_now;
      due_valid_q <= {due_valid_q[REPORT_LAG-2:0], good_last};
      due_q[0]    <= goods_q + COUNT_W'(hdr_good);
      for (int i = 1; i < REPORT_LAG; i++) due_q[i] <= due_q[i-1];
      if (ingress_sched_load_valid) report_bank_q <= !report_bank_q;
    end
  end

  a_report_after_header :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_sched_load_valid |-> (reports_q < goods_q))
  else $error("polar ingress: load report without a loading job");

  a_report_due :
  assert property (@(posedge clk) disable iff (!checks_live)
      due_valid_q[REPORT_LAG-1] |-> (reports_now >= due_q[REPORT_LAG-1]))
  else $error("polar ingress: no load report by the third cycle after tlast");

  a_report_fields :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_sched_load_valid |-> (ingress_sched_load_bank == report_bank_q)
      && ((ingress_sched_load_err == ERR_NONE) || (ingress_sched_load_err == ERR_SHORT)
          || (ingress_sched_load_err == ERR_LONG)))
  else $error("polar ingress: load report with a wrong bank or code");

  // ===========================================================================
  // Banks
  // ===========================================================================

  // A bank is held from the load report of a job until sched frees it. No
  // beat may be written to a held bank.
  logic [HELD_W-1:0] held_q[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic reported;
    logic freed;

    assign reported = ingress_sched_load_valid && (ingress_sched_load_bank == 1'(b));
    assign freed    = sched_ingress_bank_free_valid && (sched_ingress_bank_free_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[b] <= '0;
      end else begin
        held_q[b] <= held_q[b] + HELD_W'(reported) - HELD_W'(freed);
      end
    end

    a_free_held :
    assert property (@(posedge clk) disable iff (!checks_live) freed |-> (held_q[b] != '0))
    else $error("polar ingress: bank %0d freed with no job in it", b);

    a_write_free :
    assert property (@(posedge clk) disable iff (!checks_live)
        ingress_chmem_wr_valid && (ingress_chmem_wr_bank == 1'(b)) |-> (held_q[b] == '0))
    else $error("polar ingress: beat written to bank %0d before sched freed it", b);

    a_users_bound :
    assert property (@(posedge clk) disable iff (!checks_live)
        (int'(bank_users_q[b]) < USERS_MAX) && (!freed || (bank_users_q[b] != '0)))
    else $error("polar ingress: user count of bank %0d out of range", b);
  end

  // ===========================================================================
  // Channel writes
  // ===========================================================================

  // A job writes every beat of both halves once, and nothing past N / 2 of a
  // half. A LONG job ends on its expected last beat, which is complete too.
  logic [HALVES*HALF_BEATS-1:0] written_q;
  logic [HALVES*HALF_BEATS-1:0] write_bit;
  logic [HALVES*HALF_BEATS-1:0] written_now;
  logic [HALVES*HALF_BEATS-1:0] expected;
  logic [       HALF_BEATS-1:0] half_expected;

  assign write_bit   = ingress_chmem_wr_valid
                     ? (HALVES * HALF_BEATS)'(1) << (int'(ingress_chmem_wr_half) * HALF_BEATS
                                                     + int'(ingress_chmem_wr_beat))
                     : '0;
  assign written_now = written_q | write_bit;

  always_comb begin
    half_expected = '0;
    for (int i = 0; i < HALF_BEATS; i++) begin
      half_expected[i] = (HBEAT_W'(i) & ~HBEAT_W'(job_offset_mask_q)) == '0;
    end
    expected = {half_expected, half_expected};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ingress_sched_load_valid) begin
      written_q <= '0;
    end else begin
      written_q <= written_now;
    end
  end

  a_write_range :
  assert property (@(posedge clk) disable iff (!checks_live) ingress_chmem_wr_valid |-> !$isunknown(
      {ingress_chmem_wr_bank, ingress_chmem_wr_half, ingress_chmem_wr_beat}
  ) && (int'(ingress_chmem_wr_beat) < HALF_BEATS) &&
      ((ingress_chmem_wr_beat & ~HBEAT_W'(job_offset_mask_q)) == '0))
  else $error("polar ingress: channel write out of range");

  a_write_once :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_chmem_wr_valid |-> ((written_q & write_bit) == '0))
  else $error("polar ingress: channel beat written twice in one job");

  a_write_complete :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_sched_load_valid && (ingress_sched_load_err != ERR_SHORT) |->
      (written_now == expected))
  else $error("polar ingress: job load reported with beats missing");

  a_write_bank :
  assert property (@(posedge clk) disable iff (!checks_live)
      ingress_chmem_wr_valid |-> (ingress_chmem_wr_bank == report_bank_q))
  else $error("polar ingress: beat written to a bank other than the loading job's");

  // ===========================================================================
  // Throughput
  // ===========================================================================

  // Once ready has risen after a reset, the port stalls a header only for a
  // full descriptor queue, and an LLR beat only while its bank is held. The
  // bank is known from the reports once every earlier job has reported. A
  // soft-reset request closes the port a cycle before the reset lands.
  a_header_no_bubble :
  assert property (@(posedge clk) disable iff (!checks_live)
      (ready_age_q == 2'd2) && !regs_all_soft_reset && !in_packet_q &&
      (int'(desc_reserved_q) < DESC_DEPTH) |-> s_axis_tready)
  else $error("polar ingress: header stalled with a descriptor entry free");

  a_discard_no_bubble :
  assert property (@(posedge clk) disable iff (!checks_live)
      (ready_age_q == 2'd2) && !regs_all_soft_reset && in_packet_q && !job_good_q
      |-> s_axis_tready)
  else $error("polar ingress: dropped beat stalled");

  a_llr_no_bubble :
  assert property (@(posedge clk) disable iff (!checks_live)
      (ready_age_q == 2'd2) && !regs_all_soft_reset && in_packet_q && job_good_q &&
      (goods_q == reports_q + 1) && (held_q[report_bank_q] == '0) |-> s_axis_tready)
  else $error("polar ingress: LLR beat stalled with its bank free");

endmodule

bind dzg_polar_ingress dzg_polar_ingress_checker #(
    .POS_W       (POS_W),
    .USERS_W     (USERS_W),
    .DESC_COUNT_W(DESC_COUNT_W)
) u_ingress_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .hard_rst_n                   (hard_rst_n),
    .regs_all_soft_reset          (regs_all_soft_reset),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tready                (s_axis_tready),
    .s_axis_tlast                 (s_axis_tlast),
    .ingress_chmem_wr_valid       (ingress_chmem_wr_valid),
    .ingress_chmem_wr_bank        (ingress_chmem_wr_bank),
    .ingress_chmem_wr_half        (ingress_chmem_wr_half),
    .ingress_chmem_wr_beat        (ingress_chmem_wr_beat),
    .ingress_construct_desc_valid (ingress_construct_desc_valid),
    .construct_ingress_desc_ready (construct_ingress_desc_ready),
    .ingress_construct_desc       (ingress_construct_desc),
    .ingress_sched_load_valid     (ingress_sched_load_valid),
    .ingress_sched_load_bank      (ingress_sched_load_bank),
    .ingress_sched_load_err       (ingress_sched_load_err),
    .sched_ingress_bank_free_valid(sched_ingress_bank_free_valid),
    .sched_ingress_bank_free_bank (sched_ingress_bank_free_bank),
    .ingress_regs_hdr_accepted    (ingress_regs_hdr_accepted),
    .hdr_take                     (hdr_take),
    .hdr_good                     (hdr_good),
    .in_packet_q                  (in_packet_q),
    .job_good_q                   (job_good_q),
    .desc_count_q                 (desc_count_q),
    .desc_reserved_q              (desc_reserved_q),
    .bank_users_q                 (bank_users_q),
    .job_offset_mask_q            (job_offset_mask_q)
);

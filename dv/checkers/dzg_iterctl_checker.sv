// =============================================================================
// dzg_iterctl_checker.sv : step stream and sequencing handshakes
// =============================================================================

module dzg_iterctl_checker
  import dzg_pkg::*;
#(
    parameter int HB_LATENCY = 34
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ingress_iterctl_desc_valid,
    input logic                 iterctl_ingress_desc_ready,
    input desc_t                ingress_iterctl_desc,
    input logic                 iterctl_llrbuf_release,
    input logic                 iterctl_qpp_setup,
    input logic                 qpp_iterctl_ready,
    input logic                 iterctl_tail_start,
    input logic                 iterctl_all_hi_pre,
    input hi_cfg_t              iterctl_all_hi_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    input step_t                sched_all_step,
    input wstep_t               sched_qpp_wstep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 egress_iterctl_hb_free,
    input logic                 iterctl_egress_hb_claim,
    input logic                 iterctl_egress_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input done_t                iterctl_egress_job,
    /* verilator lint_on UNUSEDSIGNAL */
    // early stop and hard-bit delay
    input logic    [    NW-1:0] siso_iterctl_hard_valid,
    input logic                 crc_iterctl_verdict,
    input logic                 crc_stop,
    input logic    [HALF_W-1:0] hi_crc,
    input logic    [HALF_W-1:0] hi_announced,
    input logic                 job_done,
    input logic                 error_done,
    input logic                 done_pending,
    input logic                 iterctl_hbdelay_wr_half,
    input logic                 iterctl_hbdelay_wr_d2,
    input logic                 iterctl_hbdelay_drop
);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  step_t                step;
  step_t                step_q1;
  step_t                step_q2;
  wstep_t               wstep;
  wstep_t               wstep_q1;
  wstep_t               wstep_q2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [PRE_LEAD:1] pre_q;
  hi_cfg_t              cfg_q;
  desc_t                desc_q;
  logic                 desc_stall_q;
  logic                 qpp_ready_q;

  assign step  = sched_all_step;
  assign wstep = sched_qpp_wstep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q1      <= '0;
      step_q2      <= '0;
      wstep_q1     <= '0;
      wstep_q2     <= '0;
      pre_q        <= '0;
      cfg_q        <= '0;
      desc_q       <= '0;
      desc_stall_q <= 1'b0;
      qpp_ready_q  <= 1'b0;
    end else begin
      step_q1      <= step;
      step_q2      <= step_q1;
      wstep_q1     <= wstep;
      wstep_q2     <= wstep_q1;
      pre_q        <= {pre_q[PRE_LEAD-1:1], iterctl_all_hi_pre};
      cfg_q        <= iterctl_all_hi_cfg;
      desc_q       <= ingress_iterctl_desc;
      desc_stall_q <= ingress_iterctl_desc_valid && !iterctl_ingress_desc_ready;
      qpp_ready_q  <= qpp_iterctl_ready;
    end
  end

  // ===========================================================================
  // Step control slots
  // ===========================================================================

  a_seg1_after_seg0 :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step.valid && step.seg) || (step_q1.valid && !step_q1.seg));

  // segment 0 reads downward from the middle, segment 1 upward
  a_seg_next_step :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step_q2.valid && !step_q2.seg_last)
    || (step.valid && (step.seg == step_q2.seg)
        && (step.step == (step_q2.seg ? step_q2.step + 1'b1 : step_q2.step - 1'b1))));

  a_segs_end_together :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step_q1.valid && !step_q1.seg && step_q1.seg_last) || (step.valid && step.seg && step.seg_last));

  a_window_follows :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step_q2.valid && step_q2.win_last && !step_q2.seg_last) || step.win_first);

  a_window_inside :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step_q2.valid && !step_q2.win_last) || !step.win_first);

  a_seg_first_window :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step.valid && step.seg_first) || (step.win_first && !step.nii_valid));

  a_nii_inner_window :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step.valid && step.win_first && !step.seg_first) || step.nii_valid);

  a_nii_only_first :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step.valid && step.nii_valid) || step.win_first);

  a_first_step_lead :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(step.valid && step.seg_first && !step.seg) || pre_q[PRE_LEAD]);

  // ===========================================================================
  // Write-step order: reverse of the reads inside a window, one segment every
  // other cycle
  // ===========================================================================

  a_wstep_reverses :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(wstep.valid && !wstep.win_first)
    || (wstep_q2.valid && (wstep_q2.seg == wstep.seg)
        && (wstep.step == (wstep.seg ? wstep_q2.step - 1'b1 : wstep_q2.step + 1'b1))));

  a_wstep_alternates :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(wstep.valid && wstep_q1.valid) || (wstep.seg != wstep_q1.seg));

  // ===========================================================================
  // Announcements
  // ===========================================================================

  a_pre_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) !(iterctl_all_hi_pre && pre_q[1]));

  a_cfg_holds :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_all_hi_pre || (iterctl_all_hi_cfg == cfg_q));

  a_d2_after_setup :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(iterctl_all_hi_pre && iterctl_all_hi_cfg.code) || qpp_ready_q);

  a_code_order :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(iterctl_all_hi_pre && iterctl_all_hi_cfg.first_of_job)
    || (!iterctl_all_hi_cfg.code && iterctl_all_hi_cfg.first_of_code));

  // a write step lands at the memory LAND_LAT cycles later
  localparam int LAND_LAT = QPP_WR_LAT + XBAR_WR_LAT;
  int since_wstep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_wstep <= LAND_LAT + 1;
    else if (wstep.valid) since_wstep <= 0;
    else if (since_wstep <= LAND_LAT) since_wstep <= since_wstep + 1;
  end

  a_job_after_landing :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(iterctl_all_hi_pre && iterctl_all_hi_cfg.first_of_job) || (since_wstep >= LAND_LAT));

  logic job_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_done_q <= 1'b0;
    else job_done_q <= job_done;
  end

  a_done_after_landing :
  assert property (@(posedge clk) disable iff (!checks_on) !job_done_q || (since_wstep >= LAND_LAT));

  // the done of a decoded job leaves after its writes have left the delay queue
  int since_job_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_job_done <= -1;
    else if (job_done) since_job_done <= 0;
    else if (since_job_done >= 0) since_job_done <= since_job_done + 1;
  end

  a_done_after_queue :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(iterctl_egress_done && (iterctl_egress_job.err == ERR_NONE))
    || (since_job_done == HB_LATENCY));

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_desc_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    !desc_stall_q || (ingress_iterctl_desc_valid && (ingress_iterctl_desc == desc_q)));

  a_release_with_done :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_llrbuf_release == iterctl_egress_done);

  a_claim_when_free :
  assert property (@(posedge clk) disable iff (!checks_on)
    !iterctl_egress_hb_claim || egress_iterctl_hb_free);

  a_job_start_pulses :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_qpp_setup == iterctl_tail_start);

  a_claim_then_start :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_egress_hb_claim |=> iterctl_qpp_setup
                                || (iterctl_egress_done && (iterctl_egress_job.err != ERR_NONE)));

  a_start_after_claim :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_qpp_setup |-> $past(iterctl_egress_hb_claim));

  a_done_halves :
  assert property (@(posedge clk) disable iff (!checks_on)
    !iterctl_egress_done
    || ((iterctl_egress_job.err == ERR_NONE) == (iterctl_egress_job.halves != '0)));

  // ===========================================================================
  // Early stop by CRC and the hard-bit delay
  // ===========================================================================

  // the verdict on D1 h comes before D1 h + 2 is announced
  a_crc_verdict_in_time :
  assert property (@(posedge clk) disable iff (!checks_on)
    !crc_stop || (hi_announced <= hi_crc + HALF_W'(1)));

  a_crc_stop_on_verdict :
  assert property (@(posedge clk) disable iff (!checks_on) !crc_stop || crc_iterctl_verdict);

  // A write tag changes only while no hard decision is on its way to the
  // crossbar, so every write carries the tag of its own half-iteration
  logic       tag_d2_q;
  logic       tag_half_q;
  logic [1:0] hard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_d2_q   <= 1'b0;
      tag_half_q <= 1'b0;
      hard_q     <= '0;
    end else begin
      tag_d2_q   <= iterctl_hbdelay_wr_d2;
      tag_half_q <= iterctl_hbdelay_wr_half;
      hard_q     <= {hard_q[0], |siso_iterctl_hard_valid};
    end
  end

  a_tag_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
    !((iterctl_hbdelay_wr_d2 != tag_d2_q) || (iterctl_hbdelay_wr_half != tag_half_q))
    || !(|siso_iterctl_hard_valid || (|hard_q)));

  a_one_done_pending :
  assert property (@(posedge clk) disable iff (!checks_on) !(job_done && done_pending));

  a_error_after_pending :
  assert property (@(posedge clk) disable iff (!checks_on) !(error_done && done_pending));

  logic drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_q <= 1'b0;
    else drop_q <= iterctl_hbdelay_drop;
  end

  logic crc_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_stop_q <= 1'b0;
    else crc_stop_q <= crc_stop;
  end

  a_drop_after_crc_stop :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(iterctl_hbdelay_drop && !drop_q) || crc_stop_q);

  c_crc_stop :
  cover property (@(posedge clk) disable iff (!checks_on) crc_stop);

endmodule

bind dzg_iterctl dzg_iterctl_checker #(.HB_LATENCY(HB_LATENCY)) u_iterctl_checker (.*);

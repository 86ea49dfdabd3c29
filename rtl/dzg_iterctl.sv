// =============================================================================
// dzg_iterctl.sv : job and half-iteration sequencing
// =============================================================================

module dzg_iterctl
  import dzg_pkg::*;
#(
    parameter int HB_LATENCY = 34
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                ingress_iterctl_desc_valid,
    output logic                iterctl_ingress_desc_ready,
    input  desc_t               ingress_iterctl_desc,
    output logic                iterctl_llrbuf_release,
    output logic                iterctl_llrbuf_release_half,
    output logic                iterctl_qpp_setup,
    output logic    [QPP_W-1:0] iterctl_qpp_f1,
    output logic    [QPP_W-1:0] iterctl_qpp_f2,
    output logic    [  K_W-1:0] iterctl_qpp_k,
    output geom_t               iterctl_qpp_geom,
    input  logic                qpp_iterctl_ready,
    output logic                iterctl_tail_start,
    output logic                iterctl_tail_half,
    input  logic                tail_iterctl_ready,
    output logic                iterctl_all_hi_pre,
    output hi_cfg_t             iterctl_all_hi_cfg,
    output step_t               sched_all_step,
    output wstep_t              sched_qpp_wstep,
    input  logic    [   NW-1:0] siso_iterctl_hard_valid,
    input  logic    [   NW-1:0] siso_iterctl_agree,
    output logic                iterctl_crc_setup,
    output logic    [CRC_W-1:0] iterctl_crc_poly,
    output geom_t               iterctl_crc_geom,
    output logic                iterctl_crc_check,
    input  logic                crc_iterctl_verdict,
    input  logic                crc_iterctl_pass,
    output logic                iterctl_hbdelay_wr_half,
    output logic                iterctl_hbdelay_wr_d2,
    output logic                iterctl_hbdelay_drop,
    output logic                iterctl_hbdelay_drop_half,
    input  logic                egress_iterctl_hb_free,
    input  logic                egress_iterctl_hb_half,
    output logic                iterctl_egress_hb_claim,
    output logic                iterctl_egress_done,
    output done_t               iterctl_egress_job,
    output logic                iterctl_regs_busy
);

  typedef enum logic [2:0] {
    JOB_IDLE   = 3'd0,
    JOB_START  = 3'd1,
    JOB_TAIL   = 3'd2,
    JOB_RUN    = 3'd3,
    JOB_FINISH = 3'd4
  } job_state_e;

  // ===========================================================================
  // Next descriptor and its geometry
  // ===========================================================================

  logic  next_valid;
  logic  next_geom_valid;
  desc_t next_desc;
  geom_t next_geom;
  logic  next_take;

  assign iterctl_ingress_desc_ready = !next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid      <= 1'b0;
      next_geom_valid <= 1'b0;
    end else if (ingress_iterctl_desc_valid && iterctl_ingress_desc_ready) begin
      next_valid      <= 1'b1;
      next_geom_valid <= 1'b0;
    end else if (next_take) begin
      next_valid      <= 1'b0;
      next_geom_valid <= 1'b0;
    end else begin
      next_geom_valid <= next_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_desc <= '0;
    end else if (ingress_iterctl_desc_valid && iterctl_ingress_desc_ready) begin
      next_desc <= ingress_iterctl_desc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_geom <= '0;
    end else if (next_valid && !next_geom_valid) begin
      next_geom <= geom_of_k(next_desc.k[K_W-1:0]);
    end
  end

  // ===========================================================================
  // Job state
  // ===========================================================================

  job_state_e              state;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                   job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  geom_t                   job_geom;
  logic                    job_hb_half;
  logic       [HALF_W-1:0] job_halves_max;
  logic       [    NW-1:0] job_active;
  logic       [HALF_W-1:0] hi_announced;
  logic       [HALF_W-1:0] hi_running;
  logic       [HALF_W-1:0] hi_stop;
  logic                    stop_hit;
  logic                    job_start;
  logic                    error_done;
  logic                    job_done;
  logic                    hi_issue;
  logic                    hi_more;
  logic                    hi_next_d2;

  logic                    sched_pre_ok;
  logic                    sched_launch;
  logic                    sched_last_out;
  logic                    sched_landed;
  logic                    sched_cancel;

  logic                    next_ok;
  logic                    done_pending;
  logic                    done_fire;

  always_comb begin
    next_ok    = (state == JOB_IDLE) && next_geom_valid;
    // A rejected job also holds a hard-bit half until its status beat leaves,
    // which keeps it behind the job ahead of it in egress. It waits for the
    // delayed done of that job, so that the two reach egress in order.
    error_done = next_ok && (next_desc.err != ERR_NONE) && egress_iterctl_hb_free && !done_pending;
    job_start  = next_ok && (next_desc.err == ERR_NONE) && egress_iterctl_hb_free;
    next_take  = error_done || job_start;
    job_done   = (state == JOB_FINISH) && sched_landed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_desc       <= '0;
      job_geom       <= '0;
      job_halves_max <= '0;
      job_active     <= '0;
    end else if (job_start) begin
      job_desc       <= next_desc;
      job_geom       <= next_geom;
      job_halves_max <= {next_desc.max_iter, 1'b0};
      for (int i = 0; i < NW; i++) job_active[i] <= i < (1 << next_geom.n_log2);
    end
  end

  // the half is taken in the cycle of the claim pulse, so egress marks the same one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_hb_half <= 1'b0;
    end else if (iterctl_egress_hb_claim) begin
      job_hb_half <= egress_iterctl_hb_half;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // a half-iteration can follow while announced ones remain and no stop was found
  always_comb begin
    hi_more    = (hi_announced != job_halves_max) && !stop_hit;
    hi_next_d2 = hi_announced[0];
    hi_issue   = 1'b0;
    if ((state == JOB_TAIL) && tail_iterctl_ready && sched_pre_ok) hi_issue = 1'b1;
    if ((state == JOB_RUN) && hi_more && !sched_cancel && sched_pre_ok && !iterctl_all_hi_pre
        && (qpp_iterctl_ready || !hi_next_d2)) begin
      hi_issue = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= JOB_IDLE;
    end else begin
      case (state)
        JOB_IDLE:   if (job_start) state <= JOB_START;
        JOB_START:  state <= JOB_TAIL;
        JOB_TAIL:   if (hi_issue) state <= JOB_RUN;
        JOB_RUN: begin
          if (!hi_more && !iterctl_all_hi_pre) state <= JOB_FINISH;
        end
        JOB_FINISH: if (job_done) state <= JOB_IDLE;
        default:    state <= JOB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_announced <= '0;
    end else if (job_start) begin
      hi_announced <= '0;
    end else if (hi_issue) begin
      hi_announced <= hi_announced + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_running <= '0;
    end else if (job_start) begin
      hi_running <= '0;
    end else if (sched_launch) begin
      hi_running <= hi_announced;
    end
  end

  // ===========================================================================
  // Announcement
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_all_hi_pre <= 1'b0;
      iterctl_all_hi_cfg <= '0;
    end else begin
      iterctl_all_hi_pre <= hi_issue;
      if (hi_issue) begin
        iterctl_all_hi_cfg.code          <= hi_next_d2;
        iterctl_all_hi_cfg.first_of_job  <= hi_announced == '0;
        iterctl_all_hi_cfg.first_of_code <= hi_announced[HALF_W-1:1] == '0;
        iterctl_all_hi_cfg.alg           <= job_desc.alg;
        iterctl_all_hi_cfg.llr_half      <= job_desc.llr_half;
        iterctl_all_hi_cfg.hb_half       <= job_hb_half;
        iterctl_all_hi_cfg.geom          <= job_geom;
      end
    end
  end

  // ===========================================================================
  // Early stop by agreement
  // ===========================================================================

  logic agree_all;
  logic agree_cycle;
  logic agree_stop;

  always_comb begin
    agree_cycle = &(siso_iterctl_agree | ~siso_iterctl_hard_valid | ~job_active);
    agree_stop  = job_desc.stop_mode[1] && (hi_running >= HALF_W'(2)) && agree_all && agree_cycle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agree_all <= 1'b1;
    end else if (sched_launch) begin
      agree_all <= 1'b1;
    end else begin
      agree_all <= agree_all && agree_cycle;
    end
  end

  // The verdict is known in the last output cycle, c0' - 1, when the next
  // half-iteration is already announced. The cancel withholds all its step
  // controls, so none of its writes can reach the memories.
  assign sched_cancel = (state == JOB_RUN || state == JOB_FINISH) && sched_last_out && agree_stop;

  // ===========================================================================
  // Early stop by CRC
  // ===========================================================================

  logic              crc_stop;
  logic [HALF_W-1:0] hi_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_crc_setup <= 1'b0;
      iterctl_crc_check <= 1'b0;
    end else begin
      iterctl_crc_setup <= job_start && next_desc.stop_mode[0];
      iterctl_crc_check <= job_desc.stop_mode[0] && hi_running[0]
                           && ((state == JOB_RUN) || (state == JOB_FINISH));
    end
  end

  assign iterctl_crc_poly = job_desc.crc_poly;
  assign iterctl_crc_geom = job_geom;

  // The verdict on D1 h comes during D2 h + 1, or before its launch when that
  // waits for the QPP setup. D1 h + 2 is announced only near the end of D2
  // h + 1, well after the verdict.
  always_comb begin
    hi_crc = hi_running[0] ? hi_running : hi_running - 1'b1;
    crc_stop = crc_iterctl_verdict && crc_iterctl_pass && job_desc.stop_mode[0] && !stop_hit
               && ((state == JOB_RUN) || (state == JOB_FINISH));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_hit <= 1'b0;
      hi_stop  <= '0;
    end else if (job_start) begin
      stop_hit <= 1'b0;
      hi_stop  <= '0;
    end else if (crc_stop) begin
      stop_hit <= 1'b1;
      hi_stop  <= hi_crc;
    end else if (sched_cancel && !stop_hit) begin
      stop_hit <= 1'b1;
      hi_stop  <= hi_running;
    end
  end

  // ===========================================================================
  // Hard-bit write tags and the drop of the D2 after a CRC pass
  // ===========================================================================

  // hi_running changes two cycles after the last write of a half-iteration
  // and long before the first write of the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_hbdelay_wr_d2 <= 1'b0;
    end else begin
      iterctl_hbdelay_wr_d2 <= !hi_running[0];
    end
  end

  assign iterctl_hbdelay_wr_half = job_hb_half;

  // The D2 that follows a passing D1 runs to its end, so that none of its
  // extrinsic writes lands during the next job, and its hard bits are dropped
  // at the queue exit until the job's done has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_hbdelay_drop      <= 1'b0;
      iterctl_hbdelay_drop_half <= 1'b0;
    end else if (crc_stop) begin
      iterctl_hbdelay_drop      <= 1'b1;
      iterctl_hbdelay_drop_half <= job_hb_half;
    end else if (done_fire) begin
      iterctl_hbdelay_drop <= 1'b0;
    end
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  dzg_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .iterctl_sched_pre     (iterctl_all_hi_pre),
      .iterctl_sched_cfg     (iterctl_all_hi_cfg),
      .iterctl_sched_cancel  (sched_cancel),
      .sched_iterctl_pre_ok  (sched_pre_ok),
      .sched_iterctl_launch  (sched_launch),
      .sched_iterctl_last_out(sched_last_out),
      .sched_iterctl_landed  (sched_landed),
      .sched_all_step        (sched_all_step),
      .sched_qpp_wstep       (sched_qpp_wstep)
  );

  // ===========================================================================
  // Job start: hard-bit half, QPP setup and tails
  // ===========================================================================

  // The claim goes out in the cycle that saw the half free, so egress marks
  // the same half that iterctl records, even when the other half is released
  // in that cycle.
  assign iterctl_egress_hb_claim = job_start || error_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_qpp_setup  <= 1'b0;
      iterctl_tail_start <= 1'b0;
    end else begin
      iterctl_qpp_setup  <= job_start;
      iterctl_tail_start <= job_start;
    end
  end

  assign iterctl_qpp_f1    = job_desc.f1;
  assign iterctl_qpp_f2    = job_desc.f2;
  assign iterctl_qpp_k     = job_desc.k[K_W-1:0];
  assign iterctl_qpp_geom  = job_geom;
  assign iterctl_tail_half = job_desc.llr_half;

  // ===========================================================================
  // Job end
  // ===========================================================================

  // The done of a decoded job waits until its last hard-bit write has left
  // the delay queue. The next job can start meanwhile.
  localparam int DONE_W = $clog2(HB_LATENCY + 1);

  logic [DONE_W-1:0] done_count;

  assign done_fire = done_pending && (done_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending <= 1'b0;
      done_count   <= '0;
    end else if (job_done) begin
      done_pending <= 1'b1;
      done_count   <= DONE_W'(HB_LATENCY - 1);
    end else if (done_fire) begin
      done_pending <= 1'b0;
    end else if (done_pending) begin
      done_count <= done_count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_egress_done         <= 1'b0;
      iterctl_egress_job          <= '0;
      iterctl_llrbuf_release      <= 1'b0;
      iterctl_llrbuf_release_half <= 1'b0;
    end else begin
      iterctl_egress_done    <= error_done || done_fire;
      iterctl_llrbuf_release <= error_done || done_fire;
      if (error_done) begin
        iterctl_egress_job.tag      <= next_desc.tag;
        iterctl_egress_job.k        <= next_desc.k;
        iterctl_egress_job.fill     <= next_desc.fill;
        iterctl_egress_job.halves   <= '0;
        iterctl_egress_job.crc_sel  <= next_desc.crc_sel;
        iterctl_egress_job.crc_poly <= next_desc.crc_poly;
        iterctl_egress_job.err      <= next_desc.err;
        iterctl_egress_job.hb_half  <= egress_iterctl_hb_half;
        iterctl_llrbuf_release_half <= next_desc.llr_half;
      end else if (job_done) begin
        iterctl_egress_job.tag      <= job_desc.tag;
        iterctl_egress_job.k        <= job_desc.k;
        iterctl_egress_job.fill     <= job_desc.fill;
        iterctl_egress_job.halves   <= stop_hit ? hi_stop : hi_announced;
        iterctl_egress_job.crc_sel  <= job_desc.crc_sel;
        iterctl_egress_job.crc_poly <= job_desc.crc_poly;
        iterctl_egress_job.err      <= ERR_NONE;
        iterctl_egress_job.hb_half  <= job_hb_half;
        iterctl_llrbuf_release_half <= job_desc.llr_half;
      end
    end
  end

  assign iterctl_regs_busy = (state != JOB_IDLE) || next_valid || done_pending;

endmodule

// =============================================================================
// dzg_order_formal.sv : job order harness around iterctl and egress
// =============================================================================

module dzg_order_formal
  import dzg_pkg::*;
#(
    parameter int PROGRESS_BOUND = 320,
    parameter int MAX_ITER_TOP   = 1,
    parameter bit SCHED_FREE     = 1'b0,
    parameter bit CHECK_HALF     = 1'b1,
    parameter int HB_LATENCY     = 34
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // descriptors
    input  logic                   free_desc_valid,
    input  desc_t                  free_desc,
    // abstracted neighbours
    input  logic                   free_qpp_done,
    input  logic                   free_tail_done,
    input  logic      [    NW-1:0] free_hard_valid,
    input  logic                   free_crc_verdict,
    input  logic                   free_crc_pass,
    input  logic      [    NW-1:0] free_agree,
    input  logic                   free_wr_valid,
    input  logic      [GROUPS-1:0] free_wr_group_en,
    input  logic      [ ROW_W-1:0] free_wr_row,
    input  ext_word_t [    NW-1:0] free_wr_data,
    // output stream
    input  logic                   free_tready,
    output logic                   m_axis_tvalid,
    output logic      [      63:0] m_axis_tdata,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tuser,
    output logic                   sb_empty
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SB_DEPTH = 8;
  localparam int SB_PTR_W = $clog2(SB_DEPTH);
  localparam int SB_COUNT_W = SB_PTR_W + 1;
  localparam int SETUP_MAX = 40;
  localparam int TAIL_MAX = 8;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);
  localparam int BEATS_W = K_W - 5;

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  logic                iterctl_ingress_desc_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                iterctl_llrbuf_release;
  logic                iterctl_llrbuf_release_half;
  logic                iterctl_qpp_setup;
  logic    [QPP_W-1:0] iterctl_qpp_f1;
  logic    [QPP_W-1:0] iterctl_qpp_f2;
  logic    [  K_W-1:0] iterctl_qpp_k;
  geom_t               iterctl_qpp_geom;
  logic                iterctl_tail_half;
  logic                iterctl_all_hi_pre;
  step_t               sched_all_step;
  wstep_t              sched_qpp_wstep;
  logic                iterctl_regs_busy;
  logic    [CRC_W-1:0] iterctl_crc_poly;
  geom_t               iterctl_crc_geom;
  logic                iterctl_hbdelay_wr_half;
  logic                iterctl_hbdelay_wr_d2;
  logic                iterctl_hbdelay_drop;
  logic                iterctl_hbdelay_drop_half;
  logic                egress_regs_status_valid;
  status_t             egress_regs_status;
  logic                egress_regs_out_packet;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                qpp_iterctl_ready;
  logic                iterctl_crc_setup;
  logic                iterctl_crc_check;
  logic                crc_iterctl_verdict;
  logic                iterctl_tail_start;
  logic                tail_iterctl_ready;
  hi_cfg_t             iterctl_all_hi_cfg;
  logic                egress_iterctl_hb_free;
  logic                egress_iterctl_hb_half;
  logic                iterctl_egress_hb_claim;
  logic                iterctl_egress_done;
  done_t               iterctl_egress_job;

  dzg_iterctl #(
      .HB_LATENCY(HB_LATENCY)
  ) u_iterctl (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_iterctl_desc_valid (free_desc_valid),
      .iterctl_ingress_desc_ready (iterctl_ingress_desc_ready),
      .ingress_iterctl_desc       (free_desc),
      .iterctl_llrbuf_release     (iterctl_llrbuf_release),
      .iterctl_llrbuf_release_half(iterctl_llrbuf_release_half),
      .iterctl_qpp_setup          (iterctl_qpp_setup),
      .iterctl_qpp_f1             (iterctl_qpp_f1),
      .iterctl_qpp_f2             (iterctl_qpp_f2),
      .iterctl_qpp_k              (iterctl_qpp_k),
      .iterctl_qpp_geom           (iterctl_qpp_geom),
      .qpp_iterctl_ready          (qpp_iterctl_ready),
      .iterctl_tail_start         (iterctl_tail_start),
      .iterctl_tail_half          (iterctl_tail_half),
      .tail_iterctl_ready         (tail_iterctl_ready),
      .iterctl_all_hi_pre         (iterctl_all_hi_pre),
      .iterctl_all_hi_cfg         (iterctl_all_hi_cfg),
      .sched_all_step             (sched_all_step),
      .sched_qpp_wstep            (sched_qpp_wstep),
      .siso_iterctl_hard_valid    (free_hard_valid),
      .siso_iterctl_agree         (free_agree),
      .iterctl_crc_setup          (iterctl_crc_setup),
      .iterctl_crc_poly           (iterctl_crc_poly),
      .iterctl_crc_geom           (iterctl_crc_geom),
      .iterctl_crc_check          (iterctl_crc_check),
      .crc_iterctl_verdict        (crc_iterctl_verdict),
      .crc_iterctl_pass           (free_crc_pass),
      .iterctl_hbdelay_wr_half    (iterctl_hbdelay_wr_half),
      .iterctl_hbdelay_wr_d2      (iterctl_hbdelay_wr_d2),
      .iterctl_hbdelay_drop       (iterctl_hbdelay_drop),
      .iterctl_hbdelay_drop_half  (iterctl_hbdelay_drop_half),
      .egress_iterctl_hb_free     (egress_iterctl_hb_free),
      .egress_iterctl_hb_half     (egress_iterctl_hb_half),
      .iterctl_egress_hb_claim    (iterctl_egress_hb_claim),
      .iterctl_egress_done        (iterctl_egress_done),
      .iterctl_egress_job         (iterctl_egress_job),
      .iterctl_regs_busy          (iterctl_regs_busy)
  );

  dzg_egress u_egress (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hard_rst_n              (rst_n),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (free_tready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tuser            (m_axis_tuser),
      .xbar_extmem_wr_valid    (free_wr_valid),
      .xbar_extmem_wr_group_en (free_wr_group_en),
      .xbar_extmem_wr_row      (free_wr_row),
      .xbar_extmem_wr_data     (free_wr_data),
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

  // ===========================================================================
  // QPP setup and tails: ready within a bound, earlier when the input says so
  // ===========================================================================

  logic [5:0] qpp_busy_cycles;
  logic       qpp_busy;
  logic [3:0] tail_busy_cycles;
  logic       tail_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_busy         <= 1'b0;
      qpp_busy_cycles  <= '0;
      tail_busy        <= 1'b0;
      tail_busy_cycles <= '0;
    end else begin
      if (iterctl_qpp_setup) begin
        qpp_busy        <= 1'b1;
        qpp_busy_cycles <= '0;
      end else if (qpp_busy) begin
        qpp_busy        <= !free_qpp_done && (qpp_busy_cycles != 6'(SETUP_MAX));
        qpp_busy_cycles <= qpp_busy_cycles + 1'b1;
      end

      if (iterctl_tail_start) begin
        tail_busy        <= 1'b1;
        tail_busy_cycles <= '0;
      end else if (tail_busy) begin
        tail_busy        <= !free_tail_done && (tail_busy_cycles != 4'(TAIL_MAX));
        tail_busy_cycles <= tail_busy_cycles + 1'b1;
      end
    end
  end

  assign qpp_iterctl_ready  = !qpp_busy && !iterctl_qpp_setup;
  assign tail_iterctl_ready = !tail_busy && !iterctl_tail_start;

  // ===========================================================================
  // CRC verdict: at most one per D1 check window, at any time after it opens
  // ===========================================================================

  logic crc_allowed;

  assign crc_iterctl_verdict = free_crc_verdict && crc_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_allowed <= 1'b0;
    end else if (iterctl_crc_setup || crc_iterctl_verdict) begin
      crc_allowed <= 1'b0;
    end else if (iterctl_crc_check) begin
      crc_allowed <= 1'b1;
    end
  end

  // ===========================================================================
  // Descriptors within the abstraction
  // ===========================================================================

  // decoded jobs have K 40 or 128 and at most MAX_ITER_TOP iterations; rejected
  // jobs carry a header error code and any K
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_legal(input desc_t desc);
    logic ok;
    if (desc.err == ERR_NONE) begin
      ok = ((desc.k == K_W'(40)) || (desc.k == K_W'(128))) && (K_W'(desc.fill) < desc.k)
           && (desc.max_iter != '0) && (desc.max_iter <= ITER_W'(MAX_ITER_TOP))
           && (desc.crc_sel != CRC_SEL_BAD)
           && !((desc.crc_sel == CRC_SEL_NONE) && desc.stop_mode[0]);
    end else begin
      ok = (desc.err >= ERR_K) && (desc.err <= ERR_LONG);
    end
    return ok;
  endfunction

  function automatic logic [BEATS_W-1:0] beats_of(input desc_t desc);
    logic [K_W-1:0] bits;
    bits = desc.k - K_W'(desc.fill);
    if (desc.err != ERR_NONE) return '0;
    return BEATS_W'((bits + K_W'(63)) >> 6);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Scoreboard of accepted descriptors
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [K_W-1:0]     k;
    err_e               err;
    crc_sel_e           crc_sel;
    logic [ITER_W-1:0]  max_iter;
    logic [BEATS_W-1:0] beats;
  } expect_t;

  expect_t [  SB_DEPTH-1:0] sb_entry;
  logic    [  SB_PTR_W-1:0] sb_wr_ptr;
  logic    [  SB_PTR_W-1:0] sb_rd_ptr;
  logic    [SB_COUNT_W-1:0] sb_count;
  logic                     sb_push;
  logic                     sb_pop;
  expect_t                  sb_head;
  expect_t                  sb_new;

  logic                     beat_accept;
  logic                     status_accept;
  logic                     data_accept;
  logic    [   BEATS_W-1:0] head_beats_seen;

  assign sb_push       = free_desc_valid && iterctl_ingress_desc_ready;
  assign beat_accept   = m_axis_tvalid && free_tready;
  assign status_accept = beat_accept && m_axis_tuser;
  assign data_accept   = beat_accept && !m_axis_tuser;
  assign sb_pop        = status_accept;
  assign sb_head       = sb_entry[sb_rd_ptr];
  assign sb_empty      = sb_count == '0;

  always_comb begin
    sb_new          = '0;
    sb_new.tag      = free_desc.tag;
    sb_new.k        = free_desc.k;
    sb_new.err      = free_desc.err;
    sb_new.crc_sel  = free_desc.crc_sel;
    sb_new.max_iter = free_desc.max_iter;
    sb_new.beats    = beats_of(free_desc);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_entry  <= '0;
      sb_wr_ptr <= '0;
      sb_rd_ptr <= '0;
      sb_count  <= '0;
    end else begin
      if (sb_push) begin
        sb_entry[sb_wr_ptr] <= sb_new;
        sb_wr_ptr           <= sb_wr_ptr + 1'b1;
      end
      if (sb_pop && !sb_empty) sb_rd_ptr <= sb_rd_ptr + 1'b1;
      sb_count <= sb_count + SB_COUNT_W'(sb_push) - SB_COUNT_W'(sb_pop && !sb_empty);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_beats_seen <= '0;
    end else if (status_accept) begin
      head_beats_seen <= '0;
    end else if (data_accept) begin
      head_beats_seen <= head_beats_seen + 1'b1;
    end
  end

  // ===========================================================================
  // Progress: no long run of ready cycles with a job pending and no status
  // ===========================================================================

  logic              stall;
  logic [WAIT_W-1:0] stall_cycles;

  assign stall = !sb_empty && free_tready && !status_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles <= '0;
    end else if (!stall) begin
      stall_cycles <= '0;
    end else if (stall_cycles != '1) begin
      stall_cycles <= stall_cycles + 1'b1;
    end
  end

  // ===========================================================================
  // Hard-bit half of each job, as egress saw it claimed
  // ===========================================================================

  // Claims wait here in order for their dones, at most one per half. A
  // rejected job is claimed and done in the same cycle.
  logic [1:0] claim_half;
  logic [1:0] claim_count;
  logic       claim_head_now;
  logic       claim_any_now;

  assign claim_any_now  = (claim_count != '0) || iterctl_egress_hb_claim;
  assign claim_head_now = (claim_count != '0) ? claim_half[0] : egress_iterctl_hb_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_half  <= '0;
      claim_count <= '0;
    end else begin
      case ({
        iterctl_egress_hb_claim, iterctl_egress_done
      })
        2'b10: begin
          claim_half[claim_count[0]] <= egress_iterctl_hb_half;
          claim_count                <= claim_count + 1'b1;
        end
        2'b01: begin
          claim_half[0] <= claim_half[1];
          claim_count   <= claim_count - 1'b1;
        end
        2'b11: begin
          if (claim_count == 2'd2) claim_half <= {egress_iterctl_hb_half, claim_half[1]};
          else if (claim_count == 2'd1) claim_half[0] <= egress_iterctl_hb_half;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Stream hold
  // ===========================================================================

  logic        held_valid;
  logic [63:0] held_data;
  logic        held_last;
  logic        held_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_data  <= '0;
      held_last  <= 1'b0;
      held_user  <= 1'b0;
    end else begin
      held_valid <= m_axis_tvalid && !free_tready;
      held_data  <= m_axis_tdata;
      held_last  <= m_axis_tlast;
      held_user  <= m_axis_tuser;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  status_t status_beat;
  logic    status_known_ok;
  logic    status_tag_ok;
  logic    status_fields_ok;
  logic    status_beats_ok;
  logic    data_known_ok;
  logic    data_count_ok;
  logic    last_user_ok;
  logic    inflight_ok;
  logic    hold_ok;
  logic    progress_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    claim_ok;
  logic    done_half_ok;
  logic    done_spacing_ok;

  always_comb begin
    status_beat = status_t'(m_axis_tdata);
    status_known_ok = !sb_empty;
    status_tag_ok = status_beat.tag == sb_head.tag;
    status_fields_ok = (status_beat.k == 16'(sb_head.k)) && (status_beat.err == sb_head.err)
                       && !status_beat.aborted && (status_beat.reserved == '0)
                       && (status_beat.reserved_err == '0)
                       && (!status_beat.crc_pass || status_beat.crc_checked)
                       && ((sb_head.err == ERR_NONE)
                           ? ((status_beat.halves != '0)
                              && (status_beat.halves <= {sb_head.max_iter, 1'b0})
                              && (status_beat.crc_checked == (sb_head.crc_sel != CRC_SEL_NONE)))
                           : ((status_beat.halves == '0) && !status_beat.crc_checked));
    status_beats_ok = head_beats_seen == sb_head.beats;
    data_known_ok = !sb_empty;
    data_count_ok = head_beats_seen < sb_head.beats;
    last_user_ok = m_axis_tlast == m_axis_tuser;
    inflight_ok = !(sb_push && (sb_count == SB_COUNT_W'(SB_DEPTH)));
    hold_ok          = !held_valid || (m_axis_tvalid && (m_axis_tdata == held_data)
                                       && (m_axis_tlast == held_last)
                                       && (m_axis_tuser == held_user));
    progress_ok = !stall || (stall_cycles < WAIT_W'(PROGRESS_BOUND));
    claim_ok = egress_iterctl_hb_free && (claim_count != 2'd2);
    // a job never ends while the done of the job before it is still delayed
    done_spacing_ok = !(u_iterctl.job_done && u_iterctl.done_pending);
    done_half_ok = claim_any_now && (iterctl_egress_job.hb_half == claim_head_now);
  end

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Reset and environment
  // ---------------------------------------------------------------------------

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  m_reset :
  assume property (@(posedge clk) rst_n == !formal_first);
  m_desc_legal :
  assume property (@(posedge clk) !free_desc_valid || desc_legal(free_desc));

  // ---------------------------------------------------------------------------
  // One-expression forms for the proof
  // ---------------------------------------------------------------------------

  f_status_known :
  assert property (@(posedge clk) !checks_on || !status_accept || status_known_ok);
  f_status_tag :
  assert property (@(posedge clk) !checks_on || !status_accept || status_tag_ok);
  f_status_fields :
  assert property (@(posedge clk) !checks_on || !status_accept || status_fields_ok);
  f_status_beats :
  assert property (@(posedge clk) !checks_on || !status_accept || status_beats_ok);
  f_data_known :
  assert property (@(posedge clk) !checks_on || !data_accept || data_known_ok);
  f_data_count :
  assert property (@(posedge clk) !checks_on || !data_accept || data_count_ok);
  f_last_user :
  assert property (@(posedge clk) !checks_on || !m_axis_tvalid || last_user_ok);
  f_inflight :
  assert property (@(posedge clk) !checks_on || inflight_ok);
  f_hold :
  assert property (@(posedge clk) !checks_on || hold_ok);
  // the real scheduler keeps every job longer than the done delay; the
  // abstract tasks take that as given
  m_done_spacing :
  assume property (@(posedge clk) !SCHED_FREE || done_spacing_ok);
  f_done_spacing :
  assert property (@(posedge clk) !checks_on || SCHED_FREE || done_spacing_ok);
  f_claim :
  assert property (@(posedge clk) !checks_on || !iterctl_egress_hb_claim || claim_ok);
  f_done_half :
  assert property (@(posedge clk) !checks_on || !CHECK_HALF || !iterctl_egress_done || done_half_ok);
  // a proof with the scheduler cut free drops the bound, which needs its timing
  f_progress :
  assert property (@(posedge clk) !checks_on || SCHED_FREE || progress_ok);

  c_status_decoded :
  cover property (@(posedge clk) status_accept && (sb_head.err == ERR_NONE));
  c_two_status :
  cover property (@(posedge clk) status_accept && (sb_count == SB_COUNT_W'(2)));

`else

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------

  int          sva_failures = 0;
  logic [65:0] beat;

  assign beat = {m_axis_tdata, m_axis_tlast, m_axis_tuser};

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  m_desc_legal :
  assume property (@(posedge clk) disable iff (!checks_on) free_desc_valid |-> desc_legal(
      free_desc
  ));

  a_status_known :
  assert property (@(posedge clk) disable iff (!checks_on) status_accept |-> status_known_ok)
  else sva_fail("a_status_known");
  a_status_tag :
  assert property (@(posedge clk) disable iff (!checks_on) status_accept |-> status_tag_ok)
  else sva_fail("a_status_tag");
  a_status_fields :
  assert property (@(posedge clk) disable iff (!checks_on) status_accept |-> status_fields_ok)
  else sva_fail("a_status_fields");
  a_status_beats :
  assert property (@(posedge clk) disable iff (!checks_on) status_accept |-> status_beats_ok)
  else sva_fail("a_status_beats");
  a_data_known :
  assert property (@(posedge clk) disable iff (!checks_on) data_accept |-> data_known_ok)
  else sva_fail("a_data_known");
  a_data_count :
  assert property (@(posedge clk) disable iff (!checks_on) data_accept |-> data_count_ok)
  else sva_fail("a_data_count");
  a_last_user :
  assert property (@(posedge clk) disable iff (!checks_on) m_axis_tvalid |-> last_user_ok)
  else sva_fail("a_last_user");
  a_inflight :
  assert property (@(posedge clk) disable iff (!checks_on) sb_push |-> inflight_ok)
  else sva_fail("a_inflight");
  a_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
    m_axis_tvalid && !free_tready |=> m_axis_tvalid && $stable(
      beat
  ))
  else sva_fail("a_hold");
  a_done_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) done_spacing_ok)
  else sva_fail("a_done_spacing");
  a_claim :
  assert property (@(posedge clk) disable iff (!checks_on) iterctl_egress_hb_claim |-> claim_ok)
  else sva_fail("a_claim");
  a_done_half :
  assert property (@(posedge clk) disable iff (!checks_on) iterctl_egress_done |-> done_half_ok)
  else sva_fail("a_done_half");
  a_progress :
  assert property (@(posedge clk) disable iff (!checks_on) not (stall [* PROGRESS_BOUND + 1]))
  else sva_fail("a_progress");

`endif

endmodule

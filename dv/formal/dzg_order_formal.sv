// =============================================================================
// dzg_order_formal.sv : job order harness around iterctl and egress
// =============================================================================

module dzg_order_formal
  import dzg_pkg::*;
#(
    parameter int PROGRESS_BOUND = 320,
    parameter int MAX_ITER_TOP   = 1,
    parameter bit SCHED_FREE     = 1'b0,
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

  localparam int SB_DEPTH = 4;
  localparam int SB_PTR_W = $clog2(SB_DEPTH);
  localparam int SB_COUNT_W = SB_PTR_W + 1;
  localparam int SETUP_MAX = 40;
  localparam int TAIL_MAX = 8;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);
  localparam int BEATS_W = K_W - 5;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int QUEUE_LEN = OUT_DEPTH + 1;
  localparam int BITS_W = 16;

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
      .regs_all_soft_reset     (1'b0),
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
      ok = ((desc.k == K_FIELD_W'(40)) || (desc.k == K_FIELD_W'(128)))
           && (K_FIELD_W'(desc.fill) < desc.k)
           && (desc.max_iter != '0) && (desc.max_iter <= ITER_W'(MAX_ITER_TOP))
           && (desc.crc_sel != CRC_SEL_BAD)
           && !((desc.crc_sel == CRC_SEL_NONE) && desc.stop_mode[0]);
    end else begin
      ok = (desc.err >= ERR_K) && (desc.err <= ERR_LONG);
    end
    return ok;
  endfunction

  function automatic logic [BEATS_W-1:0] beats_of(input desc_t desc);
    logic [K_FIELD_W-1:0] bits;
    bits = desc.k - K_FIELD_W'(desc.fill);
    if (desc.err != ERR_NONE) return '0;
    return BEATS_W'((bits + K_FIELD_W'(63)) >> 6);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BEATS_W-1:0] beats_of_bits(input logic [BITS_W-1:0] bits);
    return BEATS_W'((bits + BITS_W'(63)) >> 6);
  endfunction

  function automatic logic decoded_legal(input logic [K_FIELD_W-1:0] k,
                                         input logic [FILL_W-1:0] fill);
    return ((k == K_FIELD_W'(40)) || (k == K_FIELD_W'(128))) && (K_FIELD_W'(fill) < k);
  endfunction

  // ===========================================================================
  // Scoreboard of accepted descriptors
  // ===========================================================================

  // K is kept whole, because a rejected job reports all 16 bits of its field
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [K_FIELD_W-1:0] k;
    err_e                 err;
    crc_sel_e             crc_sel;
    logic [ITER_W-1:0]    max_iter;
    logic [BEATS_W-1:0]   beats;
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

  // status beats so far, for the covers
  logic [1:0] statuses_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      statuses_seen <= '0;
    end else if (status_accept && (statuses_seen != 2'd3)) begin
      statuses_seen <= statuses_seen + 1'b1;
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
  // Owner of each hard-bit half
  // ===========================================================================

  // The claiming job is always the newest one in the scoreboard, because no
  // descriptor is taken while one waits.
  logic [1:0][SB_PTR_W-1:0] half_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_slot <= '0;
    end else if (iterctl_egress_hb_claim) begin
      half_slot[egress_iterctl_hb_half] <= sb_wr_ptr - 1'b1;
    end
  end

  // ===========================================================================
  // Job positions in iterctl and egress
  // ===========================================================================

  // Each owned half is at exactly one of these positions, listed youngest
  // first: the running job, its delayed done, the done pulse, the done stage
  // of egress, the completion order, the walk and the output queue.
  localparam int RANK_W = 3;

  logic    [         1:0]               half_owned;
  logic    [         1:0]               half_active;
  logic    [         1:0]               half_pending;
  logic    [         1:0]               half_pulse;
  logic    [         1:0]               half_s1;
  logic    [         1:0]               half_queued;
  logic    [         1:0]               half_engine;
  logic    [         1:0]               half_posted;
  logic    [         1:0]               half_head;
  logic    [         1:0][  RANK_W-1:0] half_rank;
  expect_t [         1:0]               half_expect;
  logic    [SB_PTR_W-1:0]               next_slot;
  logic    [         1:0][SB_PTR_W-1:0] half_offset;
  logic    [         1:0]               owned_count;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_owned[h] = u_egress.half_state_q[h] != 2'd0;
      half_active[h] = (u_iterctl.state != 3'd0) && (u_iterctl.job_hb_half == 1'(h));
      half_pending[h] = u_iterctl.done_pending && (iterctl_egress_job.hb_half == 1'(h));
      half_pulse[h] = iterctl_egress_done && (iterctl_egress_job.hb_half == 1'(h));
      half_s1[h] = u_egress.done_valid_s1_q && (u_egress.done_job_s1_q.hb_half == 1'(h));
      half_queued[h]  = ((u_egress.order_count_q != '0) && (u_egress.order_q[0] == 1'(h)))
                        || ((u_egress.order_count_q == 2'd2) && (u_egress.order_q[1] == 1'(h)));
      half_engine[h] = (u_egress.engine_state_q != 2'd0) && (u_egress.engine_half_q == 1'(h));
      half_expect[h] = sb_entry[half_slot[h]];
      half_offset[h] = half_slot[h] - sb_rd_ptr;
      half_head[h] = half_owned[h] && (half_offset[h] == '0);
      half_rank[h]    = half_posted[h] ? 3'd7 : half_engine[h] ? 3'd6 : half_queued[h] ? 3'd5 :
                        half_s1[h] ? 3'd4 : half_pulse[h] ? 3'd3 : half_pending[h] ? 3'd2 :
                        half_active[h] ? 3'd1 : 3'd0;
    end
    next_slot   = sb_wr_ptr - 1'b1;
    owned_count = 2'(half_owned[0]) + 2'(half_owned[1]);
  end

  // ===========================================================================
  // Output queue, stream register first
  // ===========================================================================

  logic [QUEUE_LEN-1:0]       queue_valid;
  logic [QUEUE_LEN-1:0]       queue_half;
  logic [QUEUE_LEN-1:0]       queue_user;
  logic [QUEUE_LEN-1:0][63:0] queue_data;
  logic [          1:0][ 3:0] queue_data_beats;
  logic [          1:0][ 3:0] queue_status_beats;
  logic [          1:0]       queue_any;
  logic                       queue_first_half;
  logic                       queue_nonempty;

  always_comb begin
    logic [OUT_PTR_W-1:0] fifo_slot;
    fifo_slot      = '0;
    queue_valid[0] = u_egress.u_out.tvalid_q;
    queue_half[0]  = u_egress.u_out.beat_half_q;
    queue_user[0]  = u_egress.u_out.tuser_q;
    queue_data[0]  = u_egress.u_out.tdata_q;
    for (int i = 1; i < QUEUE_LEN; i++) begin
      fifo_slot      = u_egress.u_out.rd_ptr_q + OUT_PTR_W'(i - 1);
      queue_valid[i] = 32'(u_egress.u_out.count_q) > i - 1;
      queue_half[i]  = u_egress.u_out.fifo_q[fifo_slot].half;
      queue_user[i]  = u_egress.u_out.fifo_q[fifo_slot].user;
      queue_data[i]  = u_egress.u_out.fifo_q[fifo_slot].data;
    end

    queue_data_beats   = '0;
    queue_status_beats = '0;
    for (int i = 0; i < QUEUE_LEN; i++) begin
      for (int h = 0; h < 2; h++) begin
        if (queue_valid[i] && (queue_half[i] == 1'(h))) begin
          if (queue_user[i]) queue_status_beats[h] = queue_status_beats[h] + 1'b1;
          else queue_data_beats[h] = queue_data_beats[h] + 1'b1;
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      queue_any[h]   = (queue_data_beats[h] != '0) || (queue_status_beats[h] != '0);
      half_posted[h] = queue_status_beats[h] != '0;
    end
    queue_nonempty   = queue_valid[0] || queue_valid[1];
    queue_first_half = queue_valid[0] ? queue_half[0] : queue_half[1];
  end

  // ===========================================================================
  // Bits still to come from the walk
  // ===========================================================================

  logic [BITS_W-1:0] walk_bits;
  logic [BITS_W-1:0] pipe_bits;
  logic [BITS_W-1:0] engine_bits;
  logic              engine_walk;

  always_comb begin
    engine_walk = u_egress.engine_state_q == 2'd1;
    walk_bits = BITS_W'(u_egress.walk_run_left_q) + BITS_W'(u_egress.walk_rest_q)
                + BITS_W'(u_egress.walk_bank_last_q - u_egress.walk_bank_q)
                * (BITS_W'(u_egress.walk_run_first_q) + BITS_W'(u_egress.walk_rest_first_q));
    pipe_bits = BITS_W'(u_egress.pack_fill_q)
                + (u_egress.chunk_valid_s1_q ? BITS_W'(u_egress.chunk_len_s1_q) : '0)
                + (u_egress.chunk_valid_s2_q ? BITS_W'(u_egress.chunk_len_s2_q) : '0);
    engine_bits = (engine_walk ? walk_bits : '0) + pipe_bits;
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic expect_legal(input expect_t e);
    if (e.err == ERR_NONE) begin
      return (e.max_iter != '0) && (e.max_iter <= ITER_W'(MAX_ITER_TOP))
             && (e.crc_sel != CRC_SEL_BAD) && (e.beats != '0);
    end
    return (e.err >= ERR_K) && (e.err <= ERR_LONG) && (e.beats == '0);
  endfunction

  function automatic logic desc_match(input desc_t desc, input expect_t e);
    expect_t from_desc;
    from_desc          = '0;
    from_desc.tag      = desc.tag;
    from_desc.k        = desc.k;
    from_desc.err      = desc.err;
    from_desc.crc_sel  = desc.crc_sel;
    from_desc.max_iter = desc.max_iter;
    from_desc.beats    = beats_of(desc);
    return desc_legal(desc) && (from_desc == e);
  endfunction

  function automatic logic done_match(input done_t job, input expect_t e);
    logic ok;
    ok = (job.tag == e.tag) && (job.k == e.k) && (job.crc_sel == e.crc_sel) && (job.err == e.err);
    if (e.err == ERR_NONE) begin
      ok = ok && decoded_legal(job.k, job.fill) && (job.halves != '0) &&
          (job.halves <= {e.max_iter, 1'b0}) &&
          (e.beats == beats_of_bits(BITS_W'(job.k) - BITS_W'(job.fill)));
    end else begin
      ok = ok && (job.halves == '0);
    end
    return ok;
  endfunction

  function automatic logic status_match(input logic [63:0] data, input expect_t e);
    status_t s;
    s = status_t'(data);
    return (s.tag == e.tag) && (s.k == 16'(e.k)) && (s.err == e.err) && !s.aborted
           && (s.reserved == '0) && (s.reserved_err == '0) && (!s.crc_pass || s.crc_checked)
           && ((e.err == ERR_NONE)
               ? ((s.halves != '0) && (s.halves <= {e.max_iter, 1'b0})
                  && (s.crc_checked == (e.crc_sel != CRC_SEL_NONE)))
               : ((s.halves == '0) && !s.crc_checked));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  logic inv_scoreboard_ok;
  logic inv_next_ok;
  logic inv_owner_ok;
  logic inv_order_ok;
  logic inv_claim_ok;
  logic inv_iterctl_ok;
  logic inv_done_ok;
  logic inv_egress_ok;
  logic inv_walk_ok;
  logic inv_queue_ok;
  logic inv_count_ok;
  logic inv_out_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  // scoreboard and the waiting descriptor
  always_comb begin
    logic next_ok;
    next_ok = desc_match(u_iterctl.next_desc, sb_entry[next_slot]);
    inv_scoreboard_ok = (sb_count == SB_COUNT_W'(owned_count) + SB_COUNT_W'(u_iterctl.next_valid))
                        && (sb_wr_ptr == sb_rd_ptr + SB_PTR_W'(sb_count));
    for (int s = 0; s < SB_DEPTH; s++) begin
      if (SB_PTR_W'(s - int'(sb_rd_ptr)) < SB_PTR_W'(sb_count)) begin
        inv_scoreboard_ok = inv_scoreboard_ok && expect_legal(sb_entry[s]);
      end
    end
    inv_next_ok = (!u_iterctl.next_geom_valid || u_iterctl.next_valid)
                  && (!u_iterctl.next_valid || next_ok);
  end

  // owned halves, their positions and their age
  always_comb begin
    logic [1:0] early;
    logic [1:0] late;
    logic [1:0] claimed_once;
    inv_owner_ok = 1'b1;
    for (int h = 0; h < 2; h++) begin
      early[h] = half_active[h] || half_pending[h] || half_pulse[h] || half_s1[h];
      late[h] = half_queued[h] || half_engine[h] || queue_any[h];
      claimed_once[h] = 3'(half_active[h]) + 3'(half_pending[h]) + 3'(half_pulse[h])
                        + 3'(half_s1[h]) == 3'd1;
      case (u_egress.half_state_q[h])
        2'd0: inv_owner_ok = inv_owner_ok && !early[h] && !late[h];
        2'd1: inv_owner_ok = inv_owner_ok && claimed_once[h] && !late[h];
        2'd2: begin
          inv_owner_ok = inv_owner_ok && !early[h] && half_queued[h] && !half_engine[h]
                         && !queue_any[h];
        end
        default: begin
          inv_owner_ok = inv_owner_ok && !early[h] && !half_queued[h]
                         && (half_engine[h] != half_posted[h]);
        end
      endcase
      if (half_owned[h]) begin
        inv_owner_ok = inv_owner_ok && (SB_COUNT_W'(half_offset[h]) < SB_COUNT_W'(owned_count))
                       && expect_legal(half_expect[h]);
        if (half_active[h] || half_pending[h]) begin
          inv_owner_ok = inv_owner_ok && (half_expect[h].err == ERR_NONE);
        end
      end
    end
    if (half_owned[0] && half_owned[1]) begin
      inv_owner_ok = inv_owner_ok && (half_slot[0] != half_slot[1]);
    end

    // the older of two owned halves is further along
    inv_order_ok = (u_egress.order_count_q <= 2'd2)
                   && ((u_egress.order_count_q != 2'd2)
                       || (u_egress.order_q[0] != u_egress.order_q[1]));
    for (int h = 0; h < 2; h++) begin
      if (half_head[h] && half_owned[1-h]) begin
        inv_order_ok = inv_order_ok && (half_rank[h] >= half_rank[1-h]);
        if (half_queued[h] && half_queued[1-h]) begin
          inv_order_ok = inv_order_ok && (u_egress.order_q[0] == 1'(h));
        end
      end
    end
    if (queue_nonempty) begin
      inv_order_ok = inv_order_ok && half_head[queue_first_half];
    end
    if (!half_head[0] && !half_head[1]) begin
      inv_order_ok = inv_order_ok && (head_beats_seen == '0);
    end
  end

  // the claim queue holds the halves still inside iterctl, oldest first
  always_comb begin
    logic [1:0] in_iterctl;
    in_iterctl   = half_active | half_pending | half_pulse;
    inv_claim_ok = claim_count == 2'(in_iterctl[0]) + 2'(in_iterctl[1]);
    if (claim_count != '0) begin
      inv_claim_ok = inv_claim_ok && in_iterctl[claim_half[0]]
                     && ((claim_count != 2'd2) || (claim_half[1] == !claim_half[0]));
      if (claim_count == 2'd2) inv_claim_ok = inv_claim_ok && half_active[claim_half[1]];
    end
  end

  // running job and its delayed done
  always_comb begin
    logic [HALF_W-1:0] halves_max;
    logic              running;
    halves_max = {u_iterctl.job_desc.max_iter, 1'b0};
    running = (u_iterctl.state == 3'd3) || (u_iterctl.state == 3'd4);
    inv_iterctl_ok = (u_iterctl.state <= 3'd4)
                     && !(u_iterctl.done_pending && iterctl_egress_done)
                     && (iterctl_crc_setup == ((u_iterctl.state == 3'd1)
                                               && u_iterctl.job_desc.stop_mode[0]));
    for (int h = 0; h < 2; h++) begin
      if (half_active[h]) begin
        inv_iterctl_ok = inv_iterctl_ok && desc_match(u_iterctl.job_desc, half_expect[h]) &&
            (u_iterctl.job_desc.err == ERR_NONE);
      end
    end
    if (u_iterctl.state != 3'd0) begin
      inv_iterctl_ok = inv_iterctl_ok && (u_iterctl.job_halves_max == halves_max)
                       && (u_iterctl.hi_running <= u_iterctl.hi_announced)
                       && (u_iterctl.hi_announced <= halves_max)
                       && (running ? (u_iterctl.hi_announced != '0)
                                   : ((u_iterctl.hi_announced == '0) && !u_iterctl.stop_hit
                                      && !iterctl_crc_check))
                       && (!u_iterctl.stop_hit
                           || ((u_iterctl.hi_stop != '0) && (u_iterctl.hi_stop <= halves_max)))
                       && (!(running && iterctl_crc_check) || (u_iterctl.hi_running != '0))
                       && (!((u_iterctl.state != 3'd1) && u_iterctl.job_desc.stop_mode[0]
                             && crc_allowed) || (u_iterctl.hi_running != '0));
    end
  end

  // job records on their way to the engine
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    geom_t info_geom;
    /* verilator lint_on UNUSEDSIGNAL */
    done_t info_job;
    info_geom   = '0;
    info_job    = '0;
    inv_done_ok = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (half_pending[h] || half_pulse[h]) begin
        inv_done_ok = inv_done_ok && done_match(iterctl_egress_job, half_expect[h]);
      end
      if (half_s1[h]) begin
        inv_done_ok = inv_done_ok && done_match(u_egress.done_job_s1_q, half_expect[h]);
      end
      if (half_queued[h] || half_engine[h]) begin
        info_geom = geom_of_k(u_egress.info_q[h].k[K_W-1:0]);
        info_job = '0;
        info_job.tag = u_egress.info_q[h].tag;
        info_job.k = u_egress.info_q[h].k;
        info_job.fill = u_egress.info_q[h].fill;
        info_job.halves = u_egress.info_q[h].halves;
        info_job.crc_sel = u_egress.info_q[h].crc_sel;
        info_job.err = u_egress.info_q[h].err;
        inv_done_ok = inv_done_ok && done_match(info_job, half_expect[h]) && (
            u_egress.info_q[h].n_log2 == info_geom.n_log2) && (u_egress.info_q[h].w == info_geom.w);
      end
    end
  end

  // engine, chunk pipeline and packer
  always_comb begin
    logic pipe_busy;
    logic last_s1;
    logic last_s2;
    pipe_busy = u_egress.chunk_valid_s1_q || u_egress.chunk_valid_s2_q;
    last_s1 = u_egress.chunk_valid_s1_q && u_egress.chunk_last_s1_q;
    last_s2 = u_egress.chunk_valid_s2_q && u_egress.chunk_last_s2_q;
    inv_egress_ok = (u_egress.engine_state_q != 2'd3)
                    && (!u_egress.chunk_valid_s1_q
                        || ((u_egress.chunk_len_s1_q != '0) && (u_egress.chunk_len_s1_q <= 7'd64)))
                    && (!u_egress.chunk_valid_s2_q
                        || ((u_egress.chunk_len_s2_q != '0) && (u_egress.chunk_len_s2_q <= 7'd64)))
                    && (32'(u_egress.u_out.count_q) + 32'(u_egress.chunk_valid_s1_q)
                        + 32'(u_egress.chunk_valid_s2_q) + 32'(last_s1) + 32'(last_s2)
                        <= OUT_DEPTH)
                    && !(last_s1 && last_s2) && !(last_s2 && u_egress.chunk_valid_s1_q);
    case (u_egress.engine_state_q)
      2'd0: inv_egress_ok = inv_egress_ok && !pipe_busy && (u_egress.pack_fill_q == '0);
      2'd1: begin
        inv_egress_ok = inv_egress_ok && !last_s1 && !last_s2
                        && (u_egress.info_q[u_egress.engine_half_q].err == ERR_NONE);
      end
      default: begin
        inv_egress_ok = inv_egress_ok
                        && (pipe_busy ? (last_s1 || last_s2) : (u_egress.pack_fill_q == '0));
        if (u_egress.info_q[u_egress.engine_half_q].err != ERR_NONE) begin
          inv_egress_ok = inv_egress_ok && !pipe_busy;
        end
      end
    endcase
  end

  // walk registers of a decoded job
  always_comb begin
    logic [NLOG_W-1:0] n_log2;
    logic [K_W-1:0]    w;
    n_log2 = u_egress.info_q[u_egress.engine_half_q].n_log2;
    w = u_egress.info_q[u_egress.engine_half_q].w;
    inv_walk_ok = !engine_walk
                  || ((32'(u_egress.walk_bank_last_q) == (1 << n_log2) - 1)
                      && (u_egress.walk_run_first_q == w) && (u_egress.walk_rest_first_q == '0)
                      && (u_egress.walk_rest_q == '0)
                      && (u_egress.walk_bank_q <= u_egress.walk_bank_last_q)
                      && (u_egress.walk_run_left_q != '0)
                      && (u_egress.walk_run_left_q <= u_egress.walk_run_first_q));
  end

  // each job's beats together in the output queue, its status beat last
  always_comb begin
    inv_queue_ok = (u_egress.u_out.count_q <= 4'(OUT_DEPTH))
                   && (u_egress.u_out.wr_ptr_q
                       == u_egress.u_out.rd_ptr_q + OUT_PTR_W'(u_egress.u_out.count_q));
    for (int h = 0; h < 2; h++) begin
      inv_queue_ok = inv_queue_ok && (queue_status_beats[h] <= 4'd1);
    end
    for (int i = 0; i < QUEUE_LEN; i++) begin
      if (queue_valid[i]) begin
        inv_queue_ok = inv_queue_ok && half_owned[queue_half[i]];
        if (queue_user[i]) begin
          inv_queue_ok = inv_queue_ok && status_match(queue_data[i], half_expect[queue_half[i]]);
        end
        for (int j = i + 1; j < QUEUE_LEN; j++) begin
          if (queue_valid[j] && (queue_half[j] == queue_half[i])) begin
            inv_queue_ok = inv_queue_ok && !queue_user[i];
          end
        end
        if ((i + 1 < QUEUE_LEN) && queue_valid[i+1]) begin
          inv_queue_ok = inv_queue_ok && ((queue_half[i+1] == queue_half[i]) == !queue_user[i]);
        end
      end
    end
  end

  // accepted, queued and coming beats of a job add up to its count
  always_comb begin
    logic [BITS_W-1:0] accepted;
    logic [BITS_W-1:0] to_come;
    accepted     = '0;
    to_come      = '0;
    inv_count_ok = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (half_owned[h]) begin
        accepted = half_head[h] ? BITS_W'(head_beats_seen) : '0;
        if (half_engine[h]) to_come = BITS_W'(beats_of_bits(engine_bits));
        else if (half_posted[h]) to_come = '0;
        else to_come = BITS_W'(half_expect[h].beats);
        inv_count_ok = inv_count_ok && (accepted + BITS_W'(queue_data_beats[h]) + to_come
                                        == BITS_W'(half_expect[h].beats));
      end
    end
  end

  // stream register, from reset on
  always_comb begin
    inv_out_ok = !u_egress.u_out.abort_armed_q
                 && (u_egress.u_out.datapath_alive_q
                     || (!u_egress.u_out.in_packet_q && !u_egress.u_out.tvalid_q))
                 && (!u_egress.u_out.tvalid_q || !u_egress.u_out.stale_q);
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

  // Every check is immediate, so that the induction assumes it in the same
  // step that it holds in, rather than one cycle late.
  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_desc_legal : assume (!free_desc_valid || desc_legal(free_desc));
    // the real scheduler keeps every job longer than the done delay, and the
    // abstract tasks take that as given
    m_done_spacing : assume (!SCHED_FREE || done_spacing_ok);
  end

  // ---------------------------------------------------------------------------
  // One-expression forms for the proof
  // ---------------------------------------------------------------------------

  always_comb begin
    if (checks_on) begin
      f_status_known : assert (!status_accept || status_known_ok);
      f_status_tag : assert (!status_accept || status_tag_ok);
      f_status_fields : assert (!status_accept || status_fields_ok);
      f_status_beats : assert (!status_accept || status_beats_ok);
      f_data_known : assert (!data_accept || data_known_ok);
      f_data_count : assert (!data_accept || data_count_ok);
      f_last_user : assert (!m_axis_tvalid || last_user_ok);
      f_inflight : assert (inflight_ok);
      f_hold : assert (hold_ok);
      f_done_spacing : assert (SCHED_FREE || done_spacing_ok);
      f_claim : assert (!iterctl_egress_hb_claim || claim_ok);
      f_done_half : assert (!iterctl_egress_done || done_half_ok);
      // a proof with the scheduler cut free drops the bound, which needs its timing
      f_progress : assert (SCHED_FREE || progress_ok);
    end
  end

  // The auxiliary invariants hold in reset too. They are not gated, so that
  // the induction cannot start from a state that only looks like a reset.
  always_comb begin
    f_inv_scoreboard : assert (inv_scoreboard_ok);
    f_inv_next : assert (inv_next_ok);
    f_inv_owner : assert (inv_owner_ok);
    f_inv_order : assert (inv_order_ok);
    f_inv_claim : assert (inv_claim_ok);
    f_inv_iterctl : assert (inv_iterctl_ok);
    f_inv_done : assert (inv_done_ok);
    f_inv_egress : assert (inv_egress_ok);
    f_inv_walk : assert (inv_walk_ok);
    f_inv_queue : assert (inv_queue_ok);
    f_inv_count : assert (inv_count_ok);
    f_inv_out : assert (inv_out_ok);
  end

  c_status_decoded :
  cover property (@(posedge clk) status_accept && (sb_head.err == ERR_NONE));
  c_two_status :
  cover property (@(posedge clk) status_accept && (sb_count == SB_COUNT_W'(2)));
  c_third_decoded :
  cover property (@(posedge clk) status_accept && (sb_head.err == ERR_NONE)
                  && (statuses_seen == 2'd2) && (sb_head.beats == BEATS_W'(2)));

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

  a_inv_scoreboard :
  assert property (@(posedge clk) disable iff (!checks_on) inv_scoreboard_ok)
  else sva_fail("a_inv_scoreboard");
  a_inv_next :
  assert property (@(posedge clk) disable iff (!checks_on) inv_next_ok)
  else sva_fail("a_inv_next");
  a_inv_owner :
  assert property (@(posedge clk) disable iff (!checks_on) inv_owner_ok)
  else sva_fail("a_inv_owner");
  a_inv_order :
  assert property (@(posedge clk) disable iff (!checks_on) inv_order_ok)
  else sva_fail("a_inv_order");
  a_inv_claim :
  assert property (@(posedge clk) disable iff (!checks_on) inv_claim_ok)
  else sva_fail("a_inv_claim");
  a_inv_iterctl :
  assert property (@(posedge clk) disable iff (!checks_on) inv_iterctl_ok)
  else sva_fail("a_inv_iterctl");
  a_inv_done :
  assert property (@(posedge clk) disable iff (!checks_on) inv_done_ok)
  else sva_fail("a_inv_done");
  a_inv_egress :
  assert property (@(posedge clk) disable iff (!checks_on) inv_egress_ok)
  else sva_fail("a_inv_egress");
  a_inv_walk :
  assert property (@(posedge clk) disable iff (!checks_on) inv_walk_ok)
  else sva_fail("a_inv_walk");
  a_inv_queue :
  assert property (@(posedge clk) disable iff (!checks_on) inv_queue_ok)
  else sva_fail("a_inv_queue");
  a_inv_count :
  assert property (@(posedge clk) disable iff (!checks_on) inv_count_ok)
  else sva_fail("a_inv_count");
  a_inv_out :
  assert property (@(posedge clk) disable iff (!checks_on) inv_out_ok)
  else sva_fail("a_inv_out");

`endif

endmodule

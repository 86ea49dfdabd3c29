// =============================================================================
// dzg_siso.sv : SISO worker, one trellis step per cycle
// =============================================================================

module dzg_siso
  import dzg_pkg::*;
#(
    parameter int WORKER = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  iterctl_all_hi_pre,
    input  hi_cfg_t               iterctl_all_hi_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                 sched_all_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ext_word_t             xbar_siso_rd_data,
    input  logic      [LLR_W-1:0] llrbuf_siso_sys,
    input  logic      [LLR_W-1:0] llrbuf_siso_par,
    input  nii_vec_t              siso_prev_alpha,
    output nii_vec_t              siso_next_alpha,
    input  nii_vec_t              siso_next_beta,
    output nii_vec_t              siso_prev_beta,
    input  nii_vec_t  [      1:0] tail_siso_beta,
    input  nii_vec_t              nii_siso_rd_data,
    output nii_vec_t              siso_nii_wr_data,
    output ext_word_t             siso_xbar_wr_data,
    output logic                  siso_iterctl_hard_valid,
    output logic                  siso_iterctl_hard,
    output logic                  siso_iterctl_agree
);

  localparam int BM_W = 8;

  typedef struct packed {
    logic valid;
    logic seg;
    logic seg_first;
    logic seg_last;
    logic win_first;
    logic win_last;
  } ctrl_t;

  typedef struct packed {
    logic [STATES-1:1][SM_W-1:0] metric;
    logic signed [BM_W-1:0]      bm_sys;
    logic signed [BM_W-1:0]      bm_both;
    logic signed [LLR_W-1:0]     par;
    logic signed [LLR_W-1:0]     ls;
    logic                        hard_prev;
  } entry_t;

  localparam int EntryW = $bits(entry_t);

  localparam nii_vec_t KnownVec = {(STATES - 1) {NII_KNOWN}};

  // ===========================================================================
  // Vector helpers
  // ===========================================================================

  function automatic sm_vec_t metric_of(input nii_vec_t vec);
    sm_vec_t metric;
    metric[0] = '0;
    for (int s = 1; s < STATES; s++) begin
      metric[s] = SM_W'($signed(vec[s]));
    end
    return metric;
  endfunction

  // ===========================================================================
  // Step control to the input cycle
  // ===========================================================================

  ctrl_t [IN_LAT:1] ctrl_d;
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t            ctrl_in;
  /* verilator lint_on UNUSEDSIGNAL */
  ctrl_t            ctrl_b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_d  <= '0;
      ctrl_b1 <= '0;
    end else begin
      ctrl_d[1] <= '{
          valid: sched_all_step.valid,
          seg: sched_all_step.seg,
          seg_first: sched_all_step.seg_first,
          seg_last: sched_all_step.seg_last,
          win_first: sched_all_step.win_first,
          win_last: sched_all_step.win_last
      };
      for (int stage = 2; stage <= IN_LAT; stage++) begin
        ctrl_d[stage] <= ctrl_d[stage-1];
      end
      ctrl_b1 <= ctrl_d[IN_LAT];
    end
  end

  assign ctrl_in = ctrl_d[IN_LAT];

  // ===========================================================================
  // Half-iteration configuration
  // ===========================================================================

  // The pipeline of a half-iteration runs past the next announcement, so the
  // announced values take over only one cycle before the first step input.
  hi_cfg_t cfg_next_q;
  // the write side and LLR buffer fields are not used by the worker
  /* verilator lint_off UNUSEDSIGNAL */
  hi_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    worker_active_q;
  logic    worker_last_q;
  logic    cfg_take;
  logic    worker_active;
  logic    worker_last;

  assign cfg_take = ctrl_d[IN_LAT-1].valid && ctrl_d[IN_LAT-1].seg_first && !ctrl_d[IN_LAT-1].seg;

  always_comb begin
    worker_active = (WORKER >> cfg_next_q.geom.n_log2) == 0;
    worker_last   = (WORKER + 1) == (1 << cfg_next_q.geom.n_log2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_next_q      <= '0;
      cfg_q           <= '0;
      worker_active_q <= 1'b0;
      worker_last_q   <= 1'b0;
    end else begin
      if (iterctl_all_hi_pre) begin
        cfg_next_q <= iterctl_all_hi_cfg;
      end
      if (cfg_take) begin
        cfg_q           <= cfg_next_q;
        worker_active_q <= worker_active;
        worker_last_q   <= worker_last;
      end
    end
  end

  // ===========================================================================
  // Segment boundary vectors
  // ===========================================================================

  // alpha(S0) and beta(S0) of each code come from the window passes over the
  // first windows and start the streams of the next half-iteration of the
  // code. Both streams load them in their first slot, before the window passes
  // rewrite them, so one copy per code is enough. alpha(S0 - 6) and
  // beta(S0 + 6) start the dummy passes in the same way.
  nii_vec_t [1:0] alpha_mid_q;
  nii_vec_t [1:0] beta_mid_q;
  nii_vec_t [1:0] alpha_acq_q;
  nii_vec_t [1:0] beta_acq_q;
  nii_vec_t [1:0] stream_end_q;
  nii_vec_t       stream_init_q;
  nii_vec_t [1:0] window_edge;
  nii_vec_t       nii_q;
  logic           load_init;
  logic           load_nii;

  // beta at step 0 and alpha at step W, for the neighbours' last windows
  assign siso_prev_beta = stream_end_q[0];
  assign siso_next_alpha = stream_end_q[1];

  assign load_init = ctrl_in.valid && ctrl_in.seg_first;
  assign load_nii = ctrl_in.valid && ctrl_in.win_first && !ctrl_in.seg_first;

  always_ff @(posedge clk) begin
    if (load_init) begin
      if (cfg_q.first_of_code) stream_init_q <= '0;
      else if (!ctrl_in.seg) stream_init_q <= beta_mid_q[cfg_q.code];
      else stream_init_q <= alpha_mid_q[cfg_q.code];
    end
    if (load_nii) begin
      nii_q <= cfg_q.first_of_code ? '0 : nii_siso_rd_data;
    end
  end

  // The neighbour vectors are taken in the cycle of the last window's first
  // pop. The tail vectors hold for the whole job.
  always_comb begin
    if (WORKER == 0) window_edge[0] = KnownVec;
    else window_edge[0] = siso_prev_alpha;
    if (worker_last_q) window_edge[1] = tail_siso_beta[cfg_q.code];
    else window_edge[1] = siso_next_beta;
  end

  // ===========================================================================
  // Branch metrics (input cycle)
  // ===========================================================================

  logic signed [ BM_W-1:0] bm_sys_b1;
  logic signed [ BM_W-1:0] bm_par_b1;
  logic signed [ BM_W-1:0] bm_both_b1;
  logic signed [LLR_W-1:0] ls_b1;
  logic                    hard_prev_b1;

  dzg_siso_bmu #(
      .BM_W(BM_W)
  ) u_bmu (
      .clk              (clk),
      .bmu_in_valid     (ctrl_in.valid),
      .cfg_first_of_job (cfg_q.first_of_job),
      .xbar_siso_rd_data(xbar_siso_rd_data),
      .llrbuf_siso_sys  (llrbuf_siso_sys),
      .llrbuf_siso_par  (llrbuf_siso_par),
      .bmu_out_sys      (bm_sys_b1),
      .bmu_out_par      (bm_par_b1),
      .bmu_out_both     (bm_both_b1),
      .bmu_out_ls       (ls_b1),
      .bmu_out_hard_prev(hard_prev_b1)
  );

  // ===========================================================================
  // Stream recursion and LIFO push
  // ===========================================================================

  // Segment 0 streams beta downward and segment 1 alpha upward. Each step
  // pushes the metric it starts from, beta(k + 1) or alpha(k).
  sm_vec_t stream_b1;
  logic    stream_valid_out;
  sm_vec_t stream_metric_out;
  entry_t  push_entry_b1;

  assign stream_b1 = ctrl_b1.seg_first ? metric_of(stream_init_q) : stream_metric_out;

  dzg_siso_acs #(
      .BM_W(BM_W)
  ) u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_alg        (cfg_q.alg),
      .acs_in_valid   (ctrl_b1.valid),
      .acs_in_backward(!ctrl_b1.seg),
      .acs_in_metric  (stream_b1),
      .acs_in_bm_sys  (bm_sys_b1),
      .acs_in_bm_par  (bm_par_b1),
      .acs_in_bm_both (bm_both_b1),
      .acs_out_valid  (stream_valid_out),
      .acs_out_metric (stream_metric_out)
  );

  always_comb begin
    for (int s = 1; s < STATES; s++) begin
      push_entry_b1.metric[s] = stream_b1[s] - stream_b1[0];
    end
    push_entry_b1.bm_sys    = bm_sys_b1;
    push_entry_b1.bm_both   = bm_both_b1;
    push_entry_b1.par       = LLR_W'(bm_par_b1);
    push_entry_b1.ls        = ls_b1;
    push_entry_b1.hard_prev = hard_prev_b1;
  end

  // stream end, two cycles after the segment's last step
  logic [2:1] stream_end_d;
  logic [2:1] stream_end_seg_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_end_d     <= '0;
      stream_end_seg_d <= '0;
    end else begin
      stream_end_d     <= {stream_end_d[1], ctrl_b1.valid && ctrl_b1.seg_last && ctrl_b1.win_last};
      stream_end_seg_d <= {stream_end_seg_d[1], ctrl_b1.seg};
    end
  end

  always_ff @(posedge clk) begin
    if (stream_end_d[2] && stream_valid_out) begin
      stream_end_q[stream_end_seg_d[2]] <= boundary_of(stream_metric_out);
    end
  end

  // ===========================================================================
  // Stream metric LIFO
  // ===========================================================================

  logic                         pop_valid_l1;
  logic                         pop_seg_l1;
  logic                         pop_first_l1;
  logic                         pop_last_l1;
  logic                         pop_second_l1;
  logic                         pop_first_win_l1;
  logic                         pop_last_win_l1;
  logic   [         EntryW-1:0] pop_data_l1;
  entry_t                       pop_entry_l1;
  logic                         rd_valid_l0;
  logic                         rd_seg_l0;
  logic   [$clog2(WIN_LEN)-1:0] rd_pos_l0;
  logic                         rd_first_win_l0;
  logic                         rd_second_win_l0;

  dzg_siso_lifo #(
      .WIDTH(EntryW)
  ) u_lifo (
      .clk                (clk),
      .rst_n              (rst_n),
      .lifo_push_valid    (ctrl_b1.valid),
      .lifo_push_seg      (ctrl_b1.seg),
      .lifo_push_seg_first(ctrl_b1.seg_first),
      .lifo_push_seg_last (ctrl_b1.seg_last),
      .lifo_push_win_first(ctrl_b1.win_first),
      .lifo_push_win_last (ctrl_b1.win_last),
      .lifo_push_data     (push_entry_b1),
      .lifo_pop_valid     (pop_valid_l1),
      .lifo_pop_seg       (pop_seg_l1),
      .lifo_pop_first     (pop_first_l1),
      .lifo_pop_last      (pop_last_l1),
      .lifo_pop_second    (pop_second_l1),
      .lifo_pop_first_win (pop_first_win_l1),
      .lifo_pop_last_win  (pop_last_win_l1),
      .lifo_pop_data      (pop_data_l1),
      .lifo_rd_valid      (rd_valid_l0),
      .lifo_rd_seg        (rd_seg_l0),
      .lifo_rd_pos        (rd_pos_l0),
      .lifo_rd_first_win  (rd_first_win_l0),
      .lifo_rd_second_win (rd_second_win_l0)
  );

  assign pop_entry_l1 = entry_t'(pop_data_l1);

  // ===========================================================================
  // Acquired stream starts
  // ===========================================================================

  // Each segment's first stream metrics are recomputed from a start acquired
  // over the other segment's first reads. The LLR unit takes them from the
  // side buffer in place of the LIFO entry.
  logic                        side_use_l1;
  logic                        pop_acq_l1;
  logic [STATES-1:1][SM_W-1:0] side_metric_l1;
  logic [STATES-1:1][SM_W-1:0] stream_l1;

  dzg_siso_start #(
      .BM_W(BM_W)
  ) u_start (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_alg            (cfg_q.alg),
      .cfg_first_of_code  (cfg_q.first_of_code),
      .cfg_s0             (cfg_q.geom.s0),
      .cfg_s1             (cfg_q.geom.s1),
      .start_in_valid     (ctrl_b1.valid),
      .start_in_seg       (ctrl_b1.seg),
      .start_in_seg_first (ctrl_b1.seg_first),
      .start_in_acq       ({alpha_acq_q[cfg_q.code], beta_acq_q[cfg_q.code]}),
      .start_in_bm_sys    (bm_sys_b1),
      .start_in_bm_par    (bm_par_b1),
      .start_in_bm_both   (bm_both_b1),
      .start_rd_valid     (rd_valid_l0),
      .start_rd_seg       (rd_seg_l0),
      .start_rd_pos       (rd_pos_l0),
      .start_rd_first_win (rd_first_win_l0),
      .start_rd_second_win(rd_second_win_l0),
      .start_out_use      (side_use_l1),
      .start_out_metric   (side_metric_l1),
      .start_out_acq      (pop_acq_l1)
  );

  assign stream_l1 = side_use_l1 ? side_metric_l1 : pop_entry_l1.metric;

  // ===========================================================================
  // Acquisition step
  // ===========================================================================

  // acq_valid_out marks the window start and is checked against the LIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic    acq_valid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  sm_vec_t acq_metric_out;

  dzg_siso_acs #(
      .BM_W(BM_W)
  ) u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_alg        (cfg_q.alg),
      .acs_in_valid   (ctrl_b1.valid && ctrl_b1.win_first && !ctrl_b1.seg_first),
      .acs_in_backward(ctrl_b1.seg),
      .acs_in_metric  (metric_of(nii_q)),
      .acs_in_bm_sys  (bm_sys_b1),
      .acs_in_bm_par  (bm_par_b1),
      .acs_in_bm_both (bm_both_b1),
      .acs_out_valid  (acq_valid_out),
      .acs_out_metric (acq_metric_out)
  );

  // ===========================================================================
  // Window pass
  // ===========================================================================

  // Segment 0 runs alpha upward and segment 1 beta downward. A window starts
  // from the neighbour or edge vector when it is the segment's last and from
  // the acquisition step otherwise.
  sm_vec_t window_l1;
  logic    window_valid_out;
  sm_vec_t window_metric_out;

  always_comb begin
    if (!pop_first_l1) window_l1 = window_metric_out;
    else if (pop_last_win_l1) window_l1 = metric_of(window_edge[pop_seg_l1]);
    else window_l1 = acq_metric_out;
  end

  dzg_siso_acs #(
      .BM_W(BM_W)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_alg        (cfg_q.alg),
      .acs_in_valid   (pop_valid_l1),
      .acs_in_backward(pop_seg_l1),
      .acs_in_metric  (window_l1),
      .acs_in_bm_sys  (pop_entry_l1.bm_sys),
      .acs_in_bm_par  (BM_W'(pop_entry_l1.par)),
      .acs_in_bm_both (pop_entry_l1.bm_both),
      .acs_out_valid  (window_valid_out),
      .acs_out_metric (window_metric_out)
  );

  // The first window's pass ends at S0, and one step before the end of any
  // other window's pass gives the entry of the window above (segment 0,
  // alpha(lo - 1)) or below (segment 1, beta(b + 1)). The pass over read
  // index 6 gives alpha(S0 - 6) or beta(S0 + 6).
  logic [2:1] window_mid_d;
  logic [2:1] window_nii_d;
  logic [2:1] window_acq_d;
  logic [2:1] window_seg_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_mid_d <= '0;
      window_nii_d <= '0;
      window_acq_d <= '0;
      window_seg_d <= '0;
    end else begin
      window_mid_d <= {window_mid_d[1], pop_valid_l1 && pop_last_l1 && pop_first_win_l1};
      window_nii_d <= {window_nii_d[1], pop_valid_l1 && pop_second_l1 && !pop_first_win_l1};
      window_acq_d <= {window_acq_d[1], pop_acq_l1};
      window_seg_d <= {window_seg_d[1], pop_seg_l1};
    end
  end

  always_ff @(posedge clk) begin
    if (window_mid_d[2] && window_valid_out) begin
      if (!window_seg_d[2]) alpha_mid_q[cfg_q.code] <= boundary_of(window_metric_out);
      else beta_mid_q[cfg_q.code] <= boundary_of(window_metric_out);
    end
    if (window_acq_d[2] && window_valid_out) begin
      if (!window_seg_d[2]) alpha_acq_q[cfg_q.code] <= boundary_of(window_metric_out);
      else beta_acq_q[cfg_q.code] <= boundary_of(window_metric_out);
    end
    if (window_nii_d[2] && window_valid_out) begin
      siso_nii_wr_data <= boundary_of(window_metric_out);
    end
  end

  // ===========================================================================
  // LLR and outputs
  // ===========================================================================

  logic      llr_valid;
  ext_word_t llr_word;
  logic      llr_agree;

  dzg_siso_llr #(
      .BM_W(BM_W)
  ) u_llr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_alg         (cfg_q.alg),
      .llr_in_valid    (pop_valid_l1),
      .llr_in_down     (!pop_seg_l1),
      .llr_in_stream   (stream_l1),
      .llr_in_window   (window_l1),
      .llr_in_bm_sys   (pop_entry_l1.bm_sys),
      .llr_in_par      (pop_entry_l1.par),
      .llr_in_sys      (pop_entry_l1.ls),
      .llr_in_hard_prev(pop_entry_l1.hard_prev),
      .llr_out_valid   (llr_valid),
      .llr_out_word    (llr_word),
      .llr_out_agree   (llr_agree)
  );

  assign siso_xbar_wr_data       = llr_word;
  assign siso_iterctl_hard_valid = llr_valid && worker_active_q;
  assign siso_iterctl_hard       = llr_word.hard;
  assign siso_iterctl_agree      = llr_agree;

endmodule

// =============================================================================
// dzg_addr_formal.sv : QPP addressing harness around scheduler and QPP
// =============================================================================

module dzg_addr_formal
  import dzg_pkg::*;
  import dzg_formal_pkg::*;
#(
    parameter int                   HALVES      = 2,
    parameter logic [K_CHOICES-1:0] K_ALLOWED   = 5'b01111,
    parameter bit                   FREE_TIMING = 1'b1,
    parameter int                   FIRST_CODE  = 2,
    parameter bit                   CHECK_PI    = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [      2:0] free_k_sel,
    input  logic [QPP_W-1:0] free_f1,
    input  logic [QPP_W-1:0] free_f2,
    input  logic             free_first_code,
    input  logic             free_start_go,
    input  logic             free_pre_go,
    output logic             drv_done
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int W_MAX = 64;
  localparam int T_W = $clog2(W_MAX);
  localparam int LEAD_W = $clog2(PRE_LEAD + 1);
  localparam int CLOSE_W = K_W + 1;
  localparam int COUNT_W = $clog2(HALVES + 1);

  // c0' - c0 - 2 S0, from the timing contract
  localparam int HI_TAIL = 2 * (WIN_LEN - 1) + 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT - QPP_RD_LAT + 1;

  typedef logic [NW-1:0][W_MAX-1:0] pos_map_t;

  typedef enum logic [1:0] {
    DRV_RESET = 2'd0,
    DRV_IDLE  = 2'd1,
    DRV_RUN   = 2'd2,
    DRV_DONE  = 2'd3
  } drv_state_e;

  // a single allowed K is a constant, so the proof need not carry it
  function automatic logic [K_W-1:0] k_of_sel(input logic [2:0] sel);
    logic [K_W-1:0] k;
    k = '0;
    for (int c = 0; c < K_CHOICES; c++) begin
      if (K_ALLOWED[c] && ((sel == 3'(c)) || $onehot(K_ALLOWED))) k = K_W'(K_TABLE[c]);
    end
    return k;
  endfunction

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  logic                iterctl_qpp_setup;
  logic    [QPP_W-1:0] iterctl_qpp_f1;
  logic    [QPP_W-1:0] iterctl_qpp_f2;
  logic    [  K_W-1:0] iterctl_qpp_k;
  geom_t               iterctl_qpp_geom;
  logic                qpp_iterctl_ready;
  logic                iterctl_all_hi_pre;
  hi_cfg_t             iterctl_all_hi_cfg;
  logic                sched_pre_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                sched_launch;
  logic                sched_last_out;
  logic                sched_landed;
  /* verilator lint_on UNUSEDSIGNAL */
  step_t               sched_all_step;
  wstep_t              sched_qpp_wstep;
  lanes_t              qpp_all_rd;
  lanes_t              qpp_xbar_wr;

  dzg_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .iterctl_sched_pre     (iterctl_all_hi_pre),
      .iterctl_sched_cfg     (iterctl_all_hi_cfg),
      .iterctl_sched_cancel  (1'b0),
      .sched_iterctl_pre_ok  (sched_pre_ok),
      .sched_iterctl_launch  (sched_launch),
      .sched_iterctl_last_out(sched_last_out),
      .sched_iterctl_landed  (sched_landed),
      .sched_all_step        (sched_all_step),
      .sched_qpp_wstep       (sched_qpp_wstep)
  );

  dzg_qpp u_qpp (
      .clk               (clk),
      .rst_n             (rst_n),
      .iterctl_qpp_setup (iterctl_qpp_setup),
      .iterctl_qpp_f1    (iterctl_qpp_f1),
      .iterctl_qpp_f2    (iterctl_qpp_f2),
      .iterctl_qpp_k     (iterctl_qpp_k),
      .iterctl_qpp_geom  (iterctl_qpp_geom),
      .qpp_iterctl_ready (qpp_iterctl_ready),
      .iterctl_all_hi_pre(iterctl_all_hi_pre),
      .iterctl_all_hi_cfg(iterctl_all_hi_cfg),
      .sched_all_step    (sched_all_step),
      .sched_qpp_wstep   (sched_qpp_wstep),
      .qpp_all_rd        (qpp_all_rd),
      .qpp_xbar_wr       (qpp_xbar_wr)
  );

  // ===========================================================================
  // Driver: one job, then HALVES half-iterations as the scheduler allows
  // ===========================================================================

  drv_state_e               drv_state;
  logic                     drv_start_go;
  logic                     drv_pre_go;
  logic                     drv_capture;
  logic                     drv_issue;
  logic                     drv_next_code;
  logic       [COUNT_W-1:0] drv_announced;
  logic       [COUNT_W-1:0] drv_closed;
  logic       [    K_W-1:0] job_k;
  geom_t                    job_geom;
  logic                     job_first_code;

  // fixed timing starts the job at once and announces as early as allowed
  assign drv_start_go = free_start_go || !FREE_TIMING;
  assign drv_pre_go = free_pre_go || !FREE_TIMING;
  assign drv_capture = (drv_state == DRV_IDLE) && drv_start_go;
  assign drv_next_code = job_first_code ^ drv_announced[0];

  // D2 waits for the QPP setup, as in the job sequencer
  assign drv_issue = (drv_state == DRV_RUN) && (drv_announced != COUNT_W'(HALVES))
                     && sched_pre_ok && !iterctl_all_hi_pre && drv_pre_go
                     && (qpp_iterctl_ready || !drv_next_code);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_state <= DRV_RESET;
    end else begin
      case (drv_state)
        DRV_RESET: drv_state <= DRV_IDLE;
        DRV_IDLE:  if (drv_start_go) drv_state <= DRV_RUN;
        DRV_RUN:   if (drv_closed == COUNT_W'(HALVES)) drv_state <= DRV_DONE;
        default:   ;
      endcase
    end
  end

  assign drv_done = drv_state == DRV_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_qpp_setup <= 1'b0;
      job_k             <= '0;
      job_geom          <= '0;
      job_first_code    <= 1'b0;
      iterctl_qpp_f1    <= '0;
      iterctl_qpp_f2    <= '0;
    end else begin
      iterctl_qpp_setup <= drv_capture;
      if (drv_capture) begin
        job_k          <= k_of_sel(free_k_sel);
        job_geom       <= geom_of_k(k_of_sel(free_k_sel));
        job_first_code <= (FIRST_CODE > 1) ? free_first_code : 1'(FIRST_CODE);
        iterctl_qpp_f1 <= free_f1;
        iterctl_qpp_f2 <= free_f2;
      end
    end
  end

  assign iterctl_qpp_k    = job_k;
  assign iterctl_qpp_geom = job_geom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterctl_all_hi_pre <= 1'b0;
      iterctl_all_hi_cfg <= '0;
      drv_announced      <= '0;
    end else begin
      iterctl_all_hi_pre <= drv_issue;
      if (drv_issue) begin
        iterctl_all_hi_cfg.code          <= drv_next_code;
        iterctl_all_hi_cfg.first_of_job  <= drv_announced == '0;
        iterctl_all_hi_cfg.first_of_code <= drv_announced < COUNT_W'(2);
        iterctl_all_hi_cfg.alg           <= ALG_LOG_MAP;
        iterctl_all_hi_cfg.llr_half      <= 1'b0;
        iterctl_all_hi_cfg.hb_half       <= 1'b0;
        iterctl_all_hi_cfg.geom          <= job_geom;
        drv_announced                    <= drv_announced + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Half-iteration windows from the timing contract
  // ===========================================================================

  // hi_start is c0, PRE_LEAD cycles after the pulse; hi_close is c0 + 2 S0 + HI_TAIL
  logic [ LEAD_W-1:0] lead_left;
  logic [CLOSE_W-1:0] close_left;
  logic               hi_start;
  logic               hi_close;
  logic               hi_open;
  logic               hi_code;
  logic               hi_in;

  assign hi_start = lead_left == LEAD_W'(1);
  assign hi_close = close_left == CLOSE_W'(1);
  assign hi_in    = hi_start || (hi_open && !hi_close);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_left  <= '0;
      close_left <= '0;
      hi_open    <= 1'b0;
      hi_code    <= 1'b0;
      drv_closed <= '0;
    end else begin
      if (iterctl_all_hi_pre) lead_left <= LEAD_W'(PRE_LEAD);
      else if (lead_left != '0) lead_left <= lead_left - 1'b1;

      if (hi_start) close_left <= {job_geom.s0, 1'b0} + CLOSE_W'(HI_TAIL);
      else if (close_left != '0) close_left <= close_left - 1'b1;

      if (hi_start) begin
        hi_open <= 1'b1;
        hi_code <= iterctl_all_hi_cfg.code;
      end else if (hi_close) begin
        hi_open <= 1'b0;
      end

      if (hi_close) drv_closed <= drv_closed + 1'b1;
    end
  end

  // ===========================================================================
  // Step controls aligned with the QPP outputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  step_t  [QPP_RD_LAT-1:0] rd_step_pipe;
  wstep_t [QPP_WR_LAT-1:0] wr_step_pipe;
  step_t                   rd_step;
  wstep_t                  wr_step;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_step_pipe <= '0;
      wr_step_pipe <= '0;
    end else begin
      rd_step_pipe <= {rd_step_pipe[QPP_RD_LAT-2:0], sched_all_step};
      wr_step_pipe <= {wr_step_pipe[QPP_WR_LAT-2:0], sched_qpp_wstep};
    end
  end

  assign rd_step = rd_step_pipe[QPP_RD_LAT-1];
  assign wr_step = wr_step_pipe[QPP_WR_LAT-1];

  // ===========================================================================
  // Access checks
  // ===========================================================================

  logic [NLOG_W-1:0] n_log2;
  logic [   K_W-1:0] job_w;

  assign n_log2 = job_geom.n_log2;
  assign job_w  = job_geom.w;

  /* verilator lint_off UNUSEDSIGNAL */
  // active lanes are the first N, distinct, in the fold, at a row of the job
  function automatic logic lanes_ok(input lanes_t access, input logic [NLOG_W-1:0] nl,
                                    input logic [K_W-1:0] w);
    logic [NW-1:0] used;
    logic          ok;
    used = '0;
    ok   = 1'b1;
    for (int i = 0; i < NW; i++) begin
      if (access.active[i] != (i < (1 << nl))) ok = 1'b0;
      if (access.active[i]) begin
        if (used[access.lane[i]]) ok = 1'b0;
        used[access.lane[i]] = 1'b1;
        if ((LANE_W'(access.lane[i]) >> nl) != LANE_W'(access.fold)) ok = 1'b0;
      end
    end
    if ((K_W'(access.fold) * K_W'(ROWS) + K_W'(access.row)) >= w) ok = 1'b0;
    if (access.group_en != fold_groups(nl, access.fold)) ok = 1'b0;
    return ok;
  endfunction

  // the positions of one access, or 0 when it does not touch the map
  function automatic pos_map_t access_map(input lanes_t access);
    pos_map_t map;
    map = '0;
    for (int i = 0; i < NW; i++) begin
      if (access.valid && access.active[i] && (access.row < ROW_W'(W_MAX))) begin
        map[access.lane[i]][access.row[T_W-1:0]] = 1'b1;
      end
    end
    return map;
  endfunction

  // natural position of worker i at step t, exact where K is a power of two. The
  // proofs leave it out with CHECK_PI, because its multipliers stall the solver.
  localparam int PI_W = 8;

  function automatic logic [PI_W-1:0] pi_of(input logic [PI_W-1:0] j, input logic [PI_W-1:0] f1,
                                            input logic [PI_W-1:0] f2);
    logic [PI_W-1:0] square;
    square = j * j;
    return (f1 * j) + (f2 * square);
  endfunction

  function automatic logic place_ok(input lanes_t access, input logic [K_W-1:0] t, input logic code,
                                    input logic [K_W-1:0] k, input logic [K_W-1:0] w,
                                    input logic [QPP_W-1:0] f1, input logic [QPP_W-1:0] f2);
    logic            ok;
    logic [PI_W-1:0] j;
    logic [PI_W-1:0] pi;
    ok = 1'b1;
    for (int i = 0; i < NW; i++) begin
      if (access.active[i]) begin
        if (!code) begin
          if ((access.lane[i] != LANE_W'(i)) || (K_W'(access.row) != t)) ok = 1'b0;
        end else if (CHECK_PI && ((k == K_W'(64)) || (k == K_W'(128)))) begin
          // W is 32 for both
          j  = PI_W'(i * 32) + PI_W'(t);
          pi = pi_of(j, PI_W'(f1), PI_W'(f2)) & PI_W'(k - 1'b1);
          if ((K_W'(access.row) != K_W'(pi[4:0])) || (LANE_W'(pi >> 5) != access.lane[i])) begin
            ok = 1'b0;
          end
        end
      end
    end
    if (t >= w) ok = 1'b0;
    return ok;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic     rd_lanes_ok;
  logic     wr_lanes_ok;
  pos_map_t rd_map;
  pos_map_t wr_map;
  pos_map_t rd_seen;
  pos_map_t wr_seen;
  pos_map_t rd_seen_now;
  pos_map_t wr_seen_now;
  pos_map_t full_map;

  assign rd_lanes_ok = lanes_ok(qpp_all_rd, n_log2, job_w);
  assign wr_lanes_ok = lanes_ok(qpp_xbar_wr, n_log2, job_w);
  assign rd_map      = access_map(qpp_all_rd);
  assign wr_map      = access_map(qpp_xbar_wr);

  // the maps as seen by this cycle's accesses: empty at c0
  assign rd_seen_now = hi_start ? '0 : rd_seen;
  assign wr_seen_now = hi_start ? '0 : wr_seen;

  always_comb begin
    for (int l = 0; l < NW; l++) begin
      for (int r = 0; r < W_MAX; r++) begin
        full_map[l][r] = (l < (1 << n_log2)) && (K_W'(r) < job_w);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seen <= '0;
      wr_seen <= '0;
    end else begin
      rd_seen <= rd_seen_now | rd_map;
      wr_seen <= wr_seen_now | wr_map;
    end
  end

  // ===========================================================================
  // Steps: each read and written once, written where it was read
  // ===========================================================================

  typedef struct packed {
    logic [ROW_W-1:0]          row;
    logic [NW-1:0][LANE_W-1:0] lane;
  } place_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic place_t place_of(input lanes_t access);
    place_t place;
    place.row = access.row;
    for (int i = 0; i < NW; i++) place.lane[i] = access.active[i] ? access.lane[i] : '0;
    return place;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic   [W_MAX-1:0] rd_step_seen;
  logic   [W_MAX-1:0] wr_step_seen;
  logic   [W_MAX-1:0] rd_step_seen_now;
  logic   [W_MAX-1:0] wr_step_seen_now;
  logic   [W_MAX-1:0] full_steps;
  place_t [W_MAX-1:0] step_place;
  logic   [  T_W-1:0] rd_t;
  logic   [  T_W-1:0] wr_t;

  assign rd_t             = rd_step.step[T_W-1:0];
  assign wr_t             = wr_step.step[T_W-1:0];
  assign rd_step_seen_now = hi_start ? '0 : rd_step_seen;
  assign wr_step_seen_now = hi_start ? '0 : wr_step_seen;

  always_comb begin
    for (int t = 0; t < W_MAX; t++) full_steps[t] = K_W'(t) < job_w;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_step_seen <= '0;
      wr_step_seen <= '0;
      step_place   <= '0;
    end else begin
      rd_step_seen <= rd_step_seen_now;
      wr_step_seen <= wr_step_seen_now;
      if (qpp_all_rd.valid) begin
        rd_step_seen[rd_t] <= 1'b1;
        step_place[rd_t]   <= place_of(qpp_all_rd);
      end
      if (qpp_xbar_wr.valid) wr_step_seen[wr_t] <= 1'b1;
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
  logic rd_valid_ok;
  logic wr_valid_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_once_ok;
  logic wr_once_ok;
  logic wr_after_rd_ok;
  logic rd_in_hi_ok;
  logic wr_in_hi_ok;
  logic rd_place_ok;
  logic wr_place_ok;
  logic rd_step_once_ok;
  logic wr_step_once_ok;
  logic wr_step_paired_ok;
  logic close_complete_ok;
  logic start_step_ok;
  logic job_legal;

  always_comb begin
    rd_valid_ok = qpp_all_rd.valid == rd_step.valid;
    wr_valid_ok = qpp_xbar_wr.valid == wr_step.valid;
    rd_once_ok = (rd_map & rd_seen_now) == '0;
    wr_once_ok = (wr_map & wr_seen_now) == '0;
    wr_after_rd_ok = (wr_map & ~rd_seen_now) == '0;
    rd_in_hi_ok = hi_in;
    wr_in_hi_ok = hi_in;
    rd_place_ok =
        place_ok(qpp_all_rd, rd_step.step, hi_code, job_k, job_w, iterctl_qpp_f1, iterctl_qpp_f2);
    wr_place_ok =
        place_ok(qpp_xbar_wr, wr_step.step, hi_code, job_k, job_w, iterctl_qpp_f1, iterctl_qpp_f2);
    rd_step_once_ok = !rd_step_seen_now[rd_t];
    wr_step_once_ok = !wr_step_seen_now[wr_t];
    wr_step_paired_ok = rd_step_seen_now[wr_t] && (step_place[wr_t] == place_of(qpp_xbar_wr));
    close_complete_ok = (rd_seen == full_map) && (wr_seen == full_map)
                        && (rd_step_seen == full_steps) && (wr_step_seen == full_steps);
    // segment 0 reads downward from the middle
    start_step_ok     = sched_all_step.valid && sched_all_step.seg_first && !sched_all_step.seg
                        && (sched_all_step.step == K_W'(job_geom.s0) - 1'b1);
    job_legal = (free_k_sel < 3'(K_CHOICES)) && K_ALLOWED[free_k_sel] &&
        qpp_pair_legal(int'(k_of_sel(free_k_sel)), int'(free_f1), int'(free_f2));
  end

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Reset and legal jobs
  // ---------------------------------------------------------------------------

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  m_reset :
  assume property (@(posedge clk) rst_n == !formal_first);
  m_job_legal :
  assume property (@(posedge clk) !drv_capture || job_legal);

  // ---------------------------------------------------------------------------
  // One-expression forms for the proof
  // ---------------------------------------------------------------------------

  f_rd_valid :
  assert property (@(posedge clk) !checks_on || rd_valid_ok);
  f_wr_valid :
  assert property (@(posedge clk) !checks_on || wr_valid_ok);
  f_rd_lanes :
  assert property (@(posedge clk) !checks_on || !qpp_all_rd.valid || rd_lanes_ok);
  f_wr_lanes :
  assert property (@(posedge clk) !checks_on || !qpp_xbar_wr.valid || wr_lanes_ok);
  f_rd_once :
  assert property (@(posedge clk) !checks_on || rd_once_ok);
  f_wr_once :
  assert property (@(posedge clk) !checks_on || wr_once_ok);
  f_wr_after_rd :
  assert property (@(posedge clk) !checks_on || wr_after_rd_ok);
  f_rd_in_hi :
  assert property (@(posedge clk) !checks_on || !qpp_all_rd.valid || rd_in_hi_ok);
  f_wr_in_hi :
  assert property (@(posedge clk) !checks_on || !qpp_xbar_wr.valid || wr_in_hi_ok);
  f_rd_place :
  assert property (@(posedge clk) !checks_on || !qpp_all_rd.valid || rd_place_ok);
  f_wr_place :
  assert property (@(posedge clk) !checks_on || !qpp_xbar_wr.valid || wr_place_ok);
  f_rd_step_once :
  assert property (@(posedge clk) !checks_on || !qpp_all_rd.valid || rd_step_once_ok);
  f_wr_step_once :
  assert property (@(posedge clk) !checks_on || !qpp_xbar_wr.valid || wr_step_once_ok);
  f_wr_step_paired :
  assert property (@(posedge clk) !checks_on || !qpp_xbar_wr.valid || wr_step_paired_ok);
  f_close_complete :
  assert property (@(posedge clk) !checks_on || !hi_close || close_complete_ok);
  f_start_step :
  assert property (@(posedge clk) !checks_on || !hi_start || start_step_ok);

  c_done :
  cover property (@(posedge clk) drv_done);

`else

  // ---------------------------------------------------------------------------
  // Concurrent forms for simulation
  // ---------------------------------------------------------------------------

  int sva_failures = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  m_job_legal :
  assume property (@(posedge clk) disable iff (!checks_on) drv_capture |-> job_legal);

  a_rd_valid :
  assert property (@(posedge clk) disable iff (!checks_on)
    sched_all_step.valid |-> ##QPP_RD_LAT qpp_all_rd.valid)
  else sva_fail("a_rd_valid");
  a_rd_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
    !sched_all_step.valid |-> ##QPP_RD_LAT !qpp_all_rd.valid)
  else sva_fail("a_rd_idle");
  a_wr_valid :
  assert property (@(posedge clk) disable iff (!checks_on)
    sched_qpp_wstep.valid |-> ##QPP_WR_LAT qpp_xbar_wr.valid)
  else sva_fail("a_wr_valid");
  a_wr_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
    !sched_qpp_wstep.valid |-> ##QPP_WR_LAT !qpp_xbar_wr.valid)
  else sva_fail("a_wr_idle");
  a_rd_lanes :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_all_rd.valid |-> rd_lanes_ok)
  else sva_fail("a_rd_lanes");
  a_wr_lanes :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_lanes_ok)
  else sva_fail("a_wr_lanes");
  a_rd_once :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_all_rd.valid |-> rd_once_ok)
  else sva_fail("a_rd_once");
  a_wr_once :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_once_ok)
  else sva_fail("a_wr_once");
  a_wr_after_rd :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_after_rd_ok)
  else sva_fail("a_wr_after_rd");
  a_rd_in_hi :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_all_rd.valid |-> rd_in_hi_ok)
  else sva_fail("a_rd_in_hi");
  a_wr_in_hi :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_in_hi_ok)
  else sva_fail("a_wr_in_hi");
  a_rd_place :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_all_rd.valid |-> rd_place_ok)
  else sva_fail("a_rd_place");
  a_wr_place :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_place_ok)
  else sva_fail("a_wr_place");
  a_rd_step_once :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_all_rd.valid |-> rd_step_once_ok)
  else sva_fail("a_rd_step_once");
  a_wr_step_once :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_step_once_ok)
  else sva_fail("a_wr_step_once");
  a_wr_step_paired :
  assert property (@(posedge clk) disable iff (!checks_on) qpp_xbar_wr.valid |-> wr_step_paired_ok)
  else sva_fail("a_wr_step_paired");
  a_close_complete :
  assert property (@(posedge clk) disable iff (!checks_on) hi_close |-> close_complete_ok)
  else sva_fail("a_close_complete");
  a_start_step :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_all_hi_pre |-> ##PRE_LEAD start_step_ok)
  else sva_fail("a_start_step");

`endif

endmodule

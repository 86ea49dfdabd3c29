// =============================================================================
// dzg_crc_loop.sv : in-loop CRC of D1 hard decisions
// =============================================================================

module dzg_crc_loop
  import dzg_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // job constants
    input  logic               iterctl_crc_setup,
    input  logic   [CRC_W-1:0] iterctl_crc_poly,
    input  geom_t              iterctl_crc_geom,
    // hard decisions of the running half-iteration
    input  logic               iterctl_crc_check,
    input  wstep_t             sched_crc_wstep,
    input  logic   [   NW-1:0] siso_crc_hard_valid,
    input  logic   [   NW-1:0] siso_crc_hard,
    // verdict
    output logic               crc_iterctl_verdict,
    output logic               crc_iterctl_pass
);

  localparam int WIN_LOG = $clog2(WIN_LEN);
  localparam int FOLD_TERMS = WIN_LEN;
  localparam int WALK_W = K_W + 1;
  localparam int WORKERS_W = LANE_W + 1;

  typedef logic [CRC_W-1:0] rem_t;
  typedef rem_t [CRC_W-1:0] matrix_t;

  // one step of the remainder register, v x mod G
  function automatic rem_t times_x(input rem_t value, input rem_t poly);
    return {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? poly : '0);
  endfunction

  // a times the constant whose column b is x^b c mod G
  function automatic rem_t mat_mul(input matrix_t columns, input rem_t a);
    rem_t product;
    product = '0;
    for (int b = 0; b < CRC_W; b++) product ^= columns[b] & {CRC_W{a[b]}};
    return product;
  endfunction

  // sum of the columns picked by a window word
  function automatic rem_t fold_mul(input rem_t [FOLD_TERMS-1:0] columns,
                                    input logic [WIN_LEN-1:0] word);
    rem_t product;
    product = '0;
    for (int j = 0; j < FOLD_TERMS; j++) product ^= columns[j] & {CRC_W{word[j]}};
    return product;
  endfunction

  // ===========================================================================
  // Job constants, walked one power of x per cycle
  // ===========================================================================

  // The walk visits x^k mod G for k = 0 to W + CRC_W - 1 and keeps three
  // runs of columns: x^(24+j) for the segment 1 fold, x^(S1+b) and x^(W+b)
  // for the combine. It ends W + 24 cycles after the setup. The first D1 of a
  // job ends at least 2 S0 + 46 cycles after its first step, which comes
  // after the setup, so the columns are complete before the combine needs
  // them.
  rem_t                     poly_q;
  rem_t                     walk_value_q;
  logic    [    WALK_W-1:0] walk_power_q;
  logic                     walk_active_q;
  logic    [    WALK_W-1:0] s1_power_q;
  logic    [    WALK_W-1:0] w_power_q;
  logic    [     SEG_W-1:0] seg0_top_q;
  logic    [     SEG_W-1:0] seg1_start_q;
  logic    [       K_W-1:0] final_step_q;
  logic    [   WIN_LOG-1:0] seg1_phase_q;
  rem_t                     seg0_shift_q;
  logic    [ WORKERS_W-1:0] workers_q;
  rem_t    [FOLD_TERMS-1:0] fold_cols_q;
  matrix_t                  s1_cols_q;
  matrix_t                  w_cols_q;

  logic    [     SEG_W-1:0] setup_top;
  logic                     walk_last;
  logic                     take_fold;
  logic                     take_s1;
  logic                     take_w;

  always_comb begin
    setup_top = iterctl_crc_geom.s0 - 1'b1;
    walk_last = walk_power_q == w_power_q + WALK_W'(CRC_W - 1);
    take_fold = (walk_power_q >= WALK_W'(CRC_W)) && (walk_power_q < WALK_W'(CRC_W + FOLD_TERMS));
    take_s1   = (walk_power_q >= s1_power_q) && (walk_power_q < s1_power_q + WALK_W'(CRC_W));
    take_w    = (walk_power_q >= w_power_q);
  end

  // seg0_shift_q is x^f0, f0 = ((S0 - 1) mod 16) + 1 being the length of the
  // first segment 0 window, so it needs no reduction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poly_q        <= '0;
      walk_value_q  <= '0;
      walk_power_q  <= '0;
      walk_active_q <= 1'b0;
      s1_power_q    <= '0;
      w_power_q     <= '0;
      seg0_top_q    <= '0;
      seg1_start_q  <= '0;
      final_step_q  <= '0;
      seg1_phase_q  <= '0;
      seg0_shift_q  <= '0;
      workers_q     <= '0;
    end else if (iterctl_crc_setup) begin
      poly_q        <= iterctl_crc_poly;
      walk_value_q  <= rem_t'(1);
      walk_power_q  <= '0;
      walk_active_q <= 1'b1;
      s1_power_q    <= WALK_W'(iterctl_crc_geom.s1);
      w_power_q     <= WALK_W'(iterctl_crc_geom.w);
      seg0_top_q    <= setup_top;
      seg1_start_q  <= iterctl_crc_geom.s0;
      final_step_q  <= iterctl_crc_geom.w - K_W'(WIN_LEN);
      seg1_phase_q  <= iterctl_crc_geom.w[WIN_LOG-1:0];
      seg0_shift_q  <= rem_t'(2) << setup_top[WIN_LOG-1:0];
      workers_q     <= WORKERS_W'(1) << iterctl_crc_geom.n_log2;
    end else if (walk_active_q) begin
      walk_value_q  <= times_x(walk_value_q, poly_q);
      walk_power_q  <= walk_power_q + 1'b1;
      walk_active_q <= !walk_last;
    end
  end

  // Column runs, no reset: each is filled before its first use
  always_ff @(posedge clk) begin
    if (walk_active_q && take_fold) fold_cols_q <= {walk_value_q, fold_cols_q[FOLD_TERMS-1:1]};
    if (walk_active_q && take_s1) s1_cols_q <= {walk_value_q, s1_cols_q[CRC_W-1:1]};
    if (walk_active_q && take_w) w_cols_q <= {walk_value_q, w_cols_q[CRC_W-1:1]};
  end

  // ===========================================================================
  // Window control, shared by the workers
  // ===========================================================================

  // The write-step stream leads the worker outputs by QPP_WR_LAT cycles. It is
  // delayed by one cycle less, and the control is registered into line.
  localparam int CTRL_LAG = QPP_WR_LAT - 1;

  typedef struct packed {
    logic               valid;
    logic               seg;
    logic               keep;
    logic [WIN_LEN-1:0] bit_sel;
    logic               win_end;
    logic               seg_first_win;
    logic               hi_end;
  } ctrl_t;

  wstep_t [ CTRL_LAG:0] wstep_q;
  logic   [WIN_LOG-1:0] win_index_q;
  logic   [WIN_LOG-1:0] win_index;
  logic   [  SEG_W-1:0] first_end;
  logic   [WIN_LOG-1:0] end_phase;
  ctrl_t                ctrl_next;
  ctrl_t                ctrl_q;
  wstep_t               wstep_c;

  assign wstep_q[0] = sched_crc_wstep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wstep_q[CTRL_LAG:1] <= '0;
    end else begin
      wstep_q[CTRL_LAG:1] <= wstep_q[CTRL_LAG-1:0];
    end
  end

  // Segment 1 writes a window from its top step down, so the first bit has
  // power 0 in the window word. Segment 0 writes upward, top step last, and
  // shifts its bits in from the bottom. A window ends on the step written
  // last. Every window but the first has WIN_LEN steps, which places that
  // step by its low bits: W mod 16 in segment 1 and 15 in segment 0.
  always_comb begin
    wstep_c                 = wstep_q[CTRL_LAG];
    first_end               = wstep_c.seg ? seg1_start_q : seg0_top_q;
    end_phase               = wstep_c.seg ? seg1_phase_q : WIN_LOG'(WIN_LEN - 1);
    win_index               = wstep_c.win_first ? '0 : win_index_q + 1'b1;

    ctrl_next               = '0;
    ctrl_next.valid         = wstep_c.valid && iterctl_crc_check;
    ctrl_next.seg           = wstep_c.seg;
    ctrl_next.keep          = !wstep_c.win_first;
    ctrl_next.bit_sel       = WIN_LEN'(1) << win_index;
    ctrl_next.seg_first_win = K_W'(wstep_c.step) == K_W'(first_end);
    ctrl_next.win_end       = ctrl_next.seg_first_win || (wstep_c.step[WIN_LOG-1:0] == end_phase);
    ctrl_next.hi_end        = wstep_c.seg && (wstep_c.step == final_step_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_index_q <= '0;
      ctrl_q      <= '0;
    end else begin
      if (wstep_c.valid && wstep_c.seg) win_index_q <= win_index;
      ctrl_q <= ctrl_next;
    end
  end

  // ===========================================================================
  // Segment 0 window powers
  // ===========================================================================

  // Window m of segment 0 (m = 0 at the middle) adds w_m P_m, with P_0 = 1,
  // P_1 = x^f0 and P_(m+1) = P_m x^16. After each window end the walk
  // shifts in x^j P_(m+1), j = 0 to 15, one a cycle, and stops at P_(m+2).
  // Windows end 32 cycles apart or more, so the columns are complete long
  // before the next end reads them.
  localparam int LEFT_W = $clog2(WIN_LEN + 1);

  logic                  window_end;
  rem_t                  window_power_q;
  logic [    LEFT_W-1:0] window_left_q;
  rem_t [FOLD_TERMS-1:0] window_cols_q;

  assign window_end = ctrl_q.valid && !ctrl_q.seg && ctrl_q.win_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_power_q <= '0;
      window_left_q  <= '0;
    end else if (iterctl_crc_setup) begin
      window_left_q <= '0;
    end else if (window_end) begin
      if (ctrl_q.seg_first_win) window_power_q <= seg0_shift_q;
      window_left_q <= LEFT_W'(WIN_LEN);
    end else if (window_left_q != '0) begin
      window_power_q <= times_x(window_power_q, poly_q);
      window_left_q  <= window_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (window_left_q != '0) window_cols_q <= {window_power_q, window_cols_q[FOLD_TERMS-1:1]};
  end

  // The columns of a window end are picked one cycle ahead, so the worker
  // folds see a register and no segment multiplexer.
  rem_t [FOLD_TERMS-1:0] fold_matrix_q;

  always_ff @(posedge clk) begin
    if (ctrl_next.valid && ctrl_next.win_end) begin
      fold_matrix_q <= ctrl_next.seg ? fold_cols_q : window_cols_q;
    end
  end

  // ===========================================================================
  // Worker remainders, one window word folded per window end
  // ===========================================================================

  // segment 1: R x^16 + w mod G, x^(24+j) mod G taking the bits that leave
  // the top; segment 0: R + w P_m mod G
  rem_t [NW-1:0][1:0] worker_rem;

  for (genvar worker = 0; worker < NW; worker++) begin : g_worker
    rem_t [        1:0]              rem_q;
    logic [        1:0][WIN_LEN-2:0] word_q;
    logic [WIN_LEN-1:0]              word_full;
    rem_t                            fold_base;
    logic [WIN_LEN-1:0]              fold_word;
    logic                            take;

    assign take = ctrl_q.valid && siso_crc_hard_valid[worker];

    always_comb begin
      if (ctrl_q.seg) begin
        word_full = ({1'b0, word_q[1]} & {WIN_LEN{ctrl_q.keep}})
                  | (ctrl_q.bit_sel & {WIN_LEN{siso_crc_hard[worker]}});
        fold_base = {rem_q[1][CRC_W-WIN_LEN-1:0], WIN_LEN'(0)} ^ rem_t'(word_full);
        fold_word = rem_q[1][CRC_W-1:CRC_W-WIN_LEN];
      end else begin
        word_full = {word_q[0] & {(WIN_LEN - 1) {ctrl_q.keep}}, siso_crc_hard[worker]};
        fold_base = rem_q[0];
        fold_word = word_full;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
        rem_q  <= '0;
      end else if (take) begin
        word_q[ctrl_q.seg] <= word_full[WIN_LEN-2:0];
        if (ctrl_q.win_end) begin
          rem_q[ctrl_q.seg] <= ctrl_q.seg_first_win ? rem_t'(word_full) :
              fold_base ^ fold_mul(fold_matrix_q, fold_word);
        end
      end
    end

    assign worker_rem[worker] = rem_q;
  end

  // ===========================================================================
  // Combine: Horner over the workers, one per cycle
  // ===========================================================================

  // acc <- acc x^W + (R0 x^S1 + R1) mod G, worker 0 first
  logic                 comb_active_q;
  logic [WORKERS_W-1:0] comb_worker_q;
  logic                 comb_last;
  logic                 pick_valid_q;
  logic                 pick_first_q;
  logic                 pick_last_q;
  rem_t                 pick_seg0_q;
  rem_t                 pick_seg1_q;
  logic                 term_valid_q;
  logic                 term_first_q;
  logic                 term_last_q;
  rem_t                 term_q;
  logic                 acc_done_q;
  rem_t                 acc_q;

  assign comb_last = comb_worker_q == workers_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_active_q <= 1'b0;
      comb_worker_q <= '0;
    end else if (iterctl_crc_setup) begin
      comb_active_q <= 1'b0;
      comb_worker_q <= '0;
    end else if (ctrl_q.valid && ctrl_q.hi_end) begin
      comb_active_q <= 1'b1;
      comb_worker_q <= '0;
    end else if (comb_active_q) begin
      comb_active_q <= !comb_last;
      comb_worker_q <= comb_worker_q + 1'b1;
    end
  end

  // pick stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_first_q <= 1'b0;
      pick_last_q  <= 1'b0;
    end else begin
      pick_valid_q <= comb_active_q && !iterctl_crc_setup;
      pick_first_q <= comb_worker_q == '0;
      pick_last_q  <= comb_last;
    end
  end

  always_ff @(posedge clk) begin
    if (comb_active_q) begin
      pick_seg0_q <= worker_rem[comb_worker_q[LANE_W-1:0]][0];
      pick_seg1_q <= worker_rem[comb_worker_q[LANE_W-1:0]][1];
    end
  end

  // term stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= pick_valid_q && !iterctl_crc_setup;
      term_first_q <= pick_first_q;
      term_last_q  <= pick_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_q) term_q <= mat_mul(s1_cols_q, pick_seg0_q) ^ pick_seg1_q;
  end

  // accumulate stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
      acc_q      <= '0;
    end else begin
      acc_done_q <= term_valid_q && term_last_q && !iterctl_crc_setup;
      if (term_valid_q) acc_q <= term_first_q ? term_q : mat_mul(w_cols_q, acc_q) ^ term_q;
    end
  end

  // verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_iterctl_verdict <= 1'b0;
      crc_iterctl_pass    <= 1'b0;
    end else begin
      crc_iterctl_verdict <= acc_done_q && !iterctl_crc_setup;
      crc_iterctl_pass    <= acc_done_q && !iterctl_crc_setup && (acc_q == '0);
    end
  end

endmodule

// =============================================================================
// dzg_crc_loop_checker.sv : in-loop CRC readiness and handshakes
// =============================================================================

module dzg_crc_loop_checker
  import dzg_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         iterctl_crc_setup,
    input logic                         walk_active_q,
    input logic [                K_W:0] walk_power_q,
    input logic [             LANE_W:0] workers_q,
    input logic                         ctrl_valid,
    input logic                         ctrl_seg,
    input logic                         ctrl_win_end,
    input logic                         ctrl_seg_first_win,
    input logic                         ctrl_hi_end,
    input logic [$clog2(WIN_LEN+1)-1:0] window_left_q,
    input logic [               NW-1:0] siso_crc_hard_valid,
    input logic                         comb_active_q,
    input logic                         crc_iterctl_verdict,
    input logic                         crc_iterctl_pass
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
  // Constants before use
  // ===========================================================================

  // the fold columns are picked one cycle before the window end
  a_fold_columns_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && ctrl_seg && ctrl_win_end && !ctrl_seg_first_win)
    || !walk_active_q || (int'(walk_power_q) > CRC_W + WIN_LEN))
  else $error("crc_loop: segment 1 fold before its columns are built");

  logic window_idle_q;
  logic seg0_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_idle_q <= 1'b1;
      seg0_open_q   <= 1'b0;
    end else begin
      window_idle_q <= window_left_q == '0;
      if (iterctl_crc_setup || (ctrl_valid && ctrl_hi_end)) seg0_open_q <= 1'b0;
      else if (ctrl_valid && !ctrl_seg && ctrl_win_end && ctrl_seg_first_win) seg0_open_q <= 1'b1;
    end
  end

  a_window_columns_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && !ctrl_seg && ctrl_win_end && !ctrl_seg_first_win)
    || (window_idle_q && (window_left_q == '0)))
  else $error("crc_loop: segment 0 fold while its window powers are walked");

  a_window_after_first :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && !ctrl_seg && ctrl_win_end && !ctrl_seg_first_win) || seg0_open_q)
  else $error("crc_loop: segment 0 window end before the middle window");

  a_combine_columns_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && ctrl_hi_end) || !walk_active_q)
  else $error("crc_loop: combine before its columns are built");

  a_segment0_closed :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && ctrl_hi_end) || seg0_open_q)
  else $error("crc_loop: half-iteration end without a segment 0 middle window");

  // ===========================================================================
  // Worker outputs follow the write-step stream
  // ===========================================================================

  logic [NW-1:0] active_mask;

  always_comb begin
    for (int i = 0; i < NW; i++) active_mask[i] = i < int'(workers_q);
  end

  a_hard_with_step :
  assert property (@(posedge clk) disable iff (!checks_on)
    !ctrl_valid || ((siso_crc_hard_valid & active_mask) == active_mask))
  else $error("crc_loop: worker hard decisions missing in a write step");

  a_hard_only_in_step :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(|(siso_crc_hard_valid & ~active_mask) && ctrl_valid))
  else $error("crc_loop: inactive worker delivers a hard decision");

  // segment 1 ends one cycle after segment 0
  logic seg0_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seg0_end_q <= 1'b0;
    else seg0_end_q <= ctrl_valid && !ctrl_seg && ctrl_win_end;
  end

  a_segments_end_together :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && ctrl_hi_end) || (seg0_end_q && ctrl_seg && ctrl_win_end))
  else $error("crc_loop: half-iteration end without both segment ends");

  // ===========================================================================
  // Combine and verdict
  // ===========================================================================

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(ctrl_valid && ctrl_hi_end) || !comb_active_q)
  else $error("crc_loop: combine started while one runs");

  a_pass_with_verdict :
  assert property (@(posedge clk) disable iff (!checks_on) !crc_iterctl_pass || crc_iterctl_verdict)
  else $error("crc_loop: pass without a verdict");

  // the verdict comes exactly workers + 3 cycles after the half-iteration end
  int since_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_end <= -1;
    else if (iterctl_crc_setup) since_end <= -1;
    else if (ctrl_valid && ctrl_hi_end) since_end <= 0;
    else if (since_end >= 0) since_end <= since_end + 1;
  end

  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!checks_on)
    !crc_iterctl_verdict || (since_end == int'(workers_q) + 3))
  else
    $error(
        "crc_loop: verdict %0d cycles after the end, expected %0d", since_end, int'(workers_q) + 3
    );

  logic verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) verdict_q <= 1'b0;
    else verdict_q <= crc_iterctl_verdict;
  end

  a_verdict_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) !(crc_iterctl_verdict && verdict_q))
  else $error("crc_loop: verdict longer than one cycle");

  c_pass :
  cover property (@(posedge clk) disable iff (!checks_on) crc_iterctl_verdict && crc_iterctl_pass);

  c_fail :
  cover property (@(posedge clk) disable iff (!checks_on) crc_iterctl_verdict && !crc_iterctl_pass);

endmodule

bind dzg_crc_loop dzg_crc_loop_checker u_crc_loop_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .iterctl_crc_setup  (iterctl_crc_setup),
    .walk_active_q      (walk_active_q),
    .walk_power_q       (walk_power_q),
    .workers_q          (workers_q),
    .ctrl_valid         (ctrl_q.valid),
    .ctrl_seg           (ctrl_q.seg),
    .ctrl_win_end       (ctrl_q.win_end),
    .ctrl_seg_first_win (ctrl_q.seg_first_win),
    .ctrl_hi_end        (ctrl_q.hi_end),
    .window_left_q      (window_left_q),
    .siso_crc_hard_valid(siso_crc_hard_valid),
    .comb_active_q      (comb_active_q),
    .crc_iterctl_verdict(crc_iterctl_verdict),
    .crc_iterctl_pass   (crc_iterctl_pass)
);

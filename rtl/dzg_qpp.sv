// =============================================================================
// dzg_qpp.sv : QPP read and write address generation
// =============================================================================

module dzg_qpp
  import dzg_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                iterctl_qpp_setup,
    input  logic    [QPP_W-1:0] iterctl_qpp_f1,
    input  logic    [QPP_W-1:0] iterctl_qpp_f2,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [  K_W-1:0] iterctl_qpp_k,
    /* verilator lint_on UNUSEDSIGNAL */
    input  geom_t               iterctl_qpp_geom,
    output logic                qpp_iterctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                iterctl_all_hi_pre,
    input  hi_cfg_t             iterctl_all_hi_cfg,
    input  step_t               sched_all_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wstep_t              sched_qpp_wstep,
    output lanes_t              qpp_all_rd,
    output lanes_t              qpp_xbar_wr
);

  if ((QPP_RD_LAT != 2) || (QPP_WR_LAT != 2)) begin : g_latency_check
    $error("dzg_qpp has two pipeline stages on each side");
  end

  // ===========================================================================
  // Per-job setup
  // ===========================================================================

  logic [   K_W-1:0]                      job_w;
  logic [LANE_W-1:0]                      job_bank_mask;
  logic [   K_W-1:0]                      job_inc_row;
  logic [LANE_W-1:0]                      job_inc_bank;
  logic [       1:0][K_W-1:0]             init_pos_row;
  logic [       1:0][ NW-1:0][LANE_W-1:0] init_pos_bank;
  logic [       1:0][K_W-1:0]             init_diff_row;
  logic [       1:0][ NW-1:0][LANE_W-1:0] init_diff_bank;
  logic [NLOG_W-1:0]                      job_n_log2;

  dzg_qpp_setup u_setup (
      .clk              (clk),
      .rst_n            (rst_n),
      .iterctl_qpp_setup(iterctl_qpp_setup),
      .iterctl_qpp_f1   (iterctl_qpp_f1),
      .iterctl_qpp_f2   (iterctl_qpp_f2),
      .iterctl_qpp_geom (iterctl_qpp_geom),
      .setup_ready      (qpp_iterctl_ready),
      .setup_w          (job_w),
      .setup_bank_mask  (job_bank_mask),
      .setup_inc_row    (job_inc_row),
      .setup_inc_bank   (job_inc_bank),
      .setup_pos_row    (init_pos_row),
      .setup_pos_bank   (init_pos_bank),
      .setup_diff_row   (init_diff_row),
      .setup_diff_bank  (init_diff_bank)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_n_log2 <= '0;
    end else if (iterctl_qpp_setup) begin
      job_n_log2 <= iterctl_qpp_geom.n_log2;
    end
  end

  // ===========================================================================
  // Read head: segment 0 backward from S0 - 1, segment 1 forward from S0
  // ===========================================================================

  logic                                   rd_interleaved;
  logic                                   rd_fire;
  logic [K_W-1:0]                         rd_pos_row;
  logic [ NW-1:0][LANE_W-1:0]             rd_pos_bank;
  logic [    1:0][   K_W-1:0]             rd_seg_pos_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] rd_seg_pos_bank;
  logic [    1:0][   K_W-1:0]             rd_seg_diff_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] rd_seg_diff_bank;

  assign rd_interleaved = iterctl_all_hi_cfg.code;
  assign rd_fire        = sched_all_step.valid && rd_interleaved;

  dzg_qpp_head #(
      .BACKWARD(2'b01)
  ) u_rd_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_w         (job_w),
      .job_bank_mask (job_bank_mask),
      .job_inc_row   (job_inc_row),
      .job_inc_bank  (job_inc_bank),
      .head_fire     (rd_fire),
      .head_seg      (sched_all_step.seg),
      .head_load     (sched_all_step.seg_first),
      .load_pos_row  (init_pos_row),
      .load_pos_bank (init_pos_bank),
      .load_diff_row (init_diff_row),
      .load_diff_bank(init_diff_bank),
      .seg_pos_row   (rd_seg_pos_row),
      .seg_pos_bank  (rd_seg_pos_bank),
      .seg_diff_row  (rd_seg_diff_row),
      .seg_diff_bank (rd_seg_diff_bank),
      .head_pos_row  (rd_pos_row),
      .head_pos_bank (rd_pos_bank)
  );

  // ===========================================================================
  // Snapshot at each window's last read, turned to the write direction
  // ===========================================================================

  // segment 0: (Pi(j), g(j - 1)) to (Pi(j), g(j)) by adding 2 f2
  // segment 1: (Pi(j), g(j)) to (Pi(j), g(j - 1)) by subtracting 2 f2
  logic [    1:0][   K_W-1:0]             snap_pos_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] snap_pos_bank;
  logic [    1:0][   K_W-1:0]             snap_diff_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] snap_diff_bank;
  logic [K_W-1:0]                         wrap_row;
  logic [  K_W:0]                         up_wrapped;
  logic                                   up_carry;
  logic [K_W-1:0]                         up_row;
  logic [ NW-1:0][LANE_W-1:0]             up_bank;
  logic [  K_W:0]                         down_diff;
  logic                                   down_borrow;
  logic [K_W-1:0]                         down_row;
  logic [ NW-1:0][LANE_W-1:0]             down_bank;
  logic                                   snap_fire;

  // W - 2 f2 is kept in a register, so that each wrap is one add beside the
  // plain one. The job constants hold while the setup is ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrap_row <= '0;
    else if (qpp_iterctl_ready) wrap_row <= job_w - job_inc_row;
  end

  always_comb begin
    up_wrapped  = {1'b0, rd_seg_diff_row[0]} - {1'b0, wrap_row};
    up_carry    = !up_wrapped[K_W];
    up_row      = up_carry ? up_wrapped[K_W-1:0] : rd_seg_diff_row[0] + job_inc_row;
    down_diff   = {1'b0, rd_seg_diff_row[1]} - {1'b0, job_inc_row};
    down_borrow = down_diff[K_W];
    down_row    = down_borrow ? rd_seg_diff_row[1] + wrap_row : down_diff[K_W-1:0];
    for (int i = 0; i < NW; i++) begin
      up_bank[i] = (rd_seg_diff_bank[0][i] + job_inc_bank + LANE_W'(up_carry)) & job_bank_mask;
      down_bank[i] = (rd_seg_diff_bank[1][i] - job_inc_bank - LANE_W'(down_borrow)) & job_bank_mask;
    end
  end

  assign snap_fire = rd_fire && sched_all_step.win_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pos_row   <= '0;
      snap_pos_bank  <= '0;
      snap_diff_row  <= '0;
      snap_diff_bank <= '0;
    end else begin
      if (snap_fire && !sched_all_step.seg) begin
        snap_pos_row[0]   <= rd_seg_pos_row[0];
        snap_pos_bank[0]  <= rd_seg_pos_bank[0];
        snap_diff_row[0]  <= up_row;
        snap_diff_bank[0] <= up_bank;
      end
      if (snap_fire && sched_all_step.seg) begin
        snap_pos_row[1]   <= rd_seg_pos_row[1];
        snap_pos_bank[1]  <= rd_seg_pos_bank[1];
        snap_diff_row[1]  <= down_row;
        snap_diff_bank[1] <= down_bank;
      end
    end
  end

  // ===========================================================================
  // Write head: segment 0 forward, segment 1 backward, from the snapshots
  // ===========================================================================

  // the writes of a half-iteration run past the next announcement
  logic                                   wr_interleaved;
  logic                                   wr_fire;
  logic [K_W-1:0]                         wr_pos_row;
  logic [ NW-1:0][LANE_W-1:0]             wr_pos_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    1:0][   K_W-1:0]             wr_seg_pos_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] wr_seg_pos_bank;
  logic [    1:0][   K_W-1:0]             wr_seg_diff_row;
  logic [    1:0][    NW-1:0][LANE_W-1:0] wr_seg_diff_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_interleaved <= 1'b0;
    end else if (sched_all_step.valid && sched_all_step.seg_first && !sched_all_step.seg) begin
      wr_interleaved <= rd_interleaved;
    end
  end

  assign wr_fire = sched_qpp_wstep.valid && wr_interleaved;

  dzg_qpp_head #(
      .BACKWARD(2'b10)
  ) u_wr_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_w         (job_w),
      .job_bank_mask (job_bank_mask),
      .job_inc_row   (job_inc_row),
      .job_inc_bank  (job_inc_bank),
      .head_fire     (wr_fire),
      .head_seg      (sched_qpp_wstep.seg),
      .head_load     (sched_qpp_wstep.win_first),
      .load_pos_row  (snap_pos_row),
      .load_pos_bank (snap_pos_bank),
      .load_diff_row (snap_diff_row),
      .load_diff_bank(snap_diff_bank),
      .seg_pos_row   (wr_seg_pos_row),
      .seg_pos_bank  (wr_seg_pos_bank),
      .seg_diff_row  (wr_seg_diff_row),
      .seg_diff_bank (wr_seg_diff_bank),
      .head_pos_row  (wr_pos_row),
      .head_pos_bank (wr_pos_bank)
  );

  // ===========================================================================
  // First stage: natural order in D1, heads in D2
  // ===========================================================================

  logic                       rd_valid_p1;
  logic [K_W-1:0]             rd_row_p1;
  logic [ NW-1:0][LANE_W-1:0] rd_bank_p1;
  logic                       wr_valid_p1;
  logic [K_W-1:0]             wr_row_p1;
  logic [ NW-1:0][LANE_W-1:0] wr_bank_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_p1 <= 1'b0;
      rd_row_p1   <= '0;
      rd_bank_p1  <= '0;
    end else begin
      rd_valid_p1 <= sched_all_step.valid;
      if (sched_all_step.valid) begin
        rd_row_p1 <= rd_interleaved ? rd_pos_row : sched_all_step.step;
        for (int i = 0; i < NW; i++) begin
          rd_bank_p1[i] <= rd_interleaved ? rd_pos_bank[i] : LANE_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_p1 <= 1'b0;
      wr_row_p1   <= '0;
      wr_bank_p1  <= '0;
    end else begin
      wr_valid_p1 <= sched_qpp_wstep.valid;
      if (sched_qpp_wstep.valid) begin
        wr_row_p1 <= wr_interleaved ? wr_pos_row : sched_qpp_wstep.step;
        for (int i = 0; i < NW; i++) begin
          wr_bank_p1[i] <= wr_interleaved ? wr_pos_bank[i] : LANE_W'(i);
        end
      end
    end
  end

  // ===========================================================================
  // Second stage: fold, lane row and lanes
  // ===========================================================================

  dzg_qpp_lanes u_rd_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_n_log2  (job_n_log2),
      .access_valid(rd_valid_p1),
      .access_row  (rd_row_p1),
      .access_bank (rd_bank_p1),
      .access_lanes(qpp_all_rd)
  );

  dzg_qpp_lanes u_wr_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_n_log2  (job_n_log2),
      .access_valid(wr_valid_p1),
      .access_row  (wr_row_p1),
      .access_bank (wr_bank_p1),
      .access_lanes(qpp_xbar_wr)
  );

endmodule

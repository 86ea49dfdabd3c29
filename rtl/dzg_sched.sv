// =============================================================================
// dzg_sched.sv : step and write-step control streams
// =============================================================================

module dzg_sched
  import dzg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    iterctl_sched_pre,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hi_cfg_t iterctl_sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    iterctl_sched_cancel,
    output logic    sched_iterctl_pre_ok,
    output logic    sched_iterctl_launch,
    output logic    sched_iterctl_last_out,
    output logic    sched_iterctl_landed,
    output step_t   sched_all_step,
    output wstep_t  sched_qpp_wstep
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // c0' - c0 beyond the read slots: last write slot, worker and write latency
  localparam int HI_TAIL = 2 * (WIN_LEN - 1) + 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT - QPP_RD_LAT + 1;
  localparam int WSTEP_DELAY = IN_LAT + SISO_LAT - QPP_WR_LAT;
  localparam int TIME_W = K_W + 1;
  localparam int WIN_W = $clog2(WIN_LEN + 1);
  localparam int ENTRY_W = NII_ROW_W;
  localparam int PRE_W = $clog2(PRE_LEAD + 1);
  localparam int WIN_LOG = $clog2(WIN_LEN);

  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  // the first window takes the remainder, 1 to WIN_LEN steps
  function automatic logic [WIN_W-1:0] first_window_len(input logic [WIN_LOG-1:0] steps_low);
    logic [WIN_LOG-1:0] rest;
    rest = steps_low - 1'b1;
    return WIN_W'(rest) + 1'b1;
  endfunction

  // ===========================================================================
  // Half-iteration constants, derived from the announced configuration
  // ===========================================================================

  logic [    K_W-1:0] cfg_s0_p1;
  logic               cfg_odd_p1;
  logic [  WIN_W-1:0] cfg_first_len0_p1;
  logic [  WIN_W-1:0] cfg_first_len1_p1;
  logic [    K_W-1:0] cfg_start0_p1;
  logic [    K_W-1:0] cfg_end1_p1;
  logic [    K_W-1:0] cfg_slot_end_p1;
  logic [ FOLD_W-1:0] cfg_nii_fold1_p1;
  logic [ENTRY_W-1:0] cfg_nii_entry1_p1;
  logic [ TIME_W-1:0] cfg_time_pre_p1;
  logic [ TIME_W-1:0] cfg_time_last_p1;
  logic [ TIME_W-1:0] cfg_time_landed_p1;
  logic               cfg_code_p1;

  logic [    K_W-1:0] seg1_windows_inner;
  logic [ FOLD_W-1:0] seg1_fold;
  logic [ENTRY_W-1:0] seg1_entry;

  // segment 1 NII entries start after the inner windows of segment 0
  always_comb begin
    seg1_windows_inner = K_W'((iterctl_sched_cfg.geom.s0 - 1'b1) >> WIN_LOG);
    seg1_fold          = '0;
    for (int f = 1; f < FOLDS; f++) begin
      if (seg1_windows_inner >= K_W'(f * NII_ENTRIES)) seg1_fold = FOLD_W'(f);
    end
    seg1_entry = ENTRY_W'(seg1_windows_inner - K_W'(int'(seg1_fold) * NII_ENTRIES));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_s0_p1          <= '0;
      cfg_odd_p1         <= 1'b0;
      cfg_first_len0_p1  <= '0;
      cfg_first_len1_p1  <= '0;
      cfg_start0_p1      <= '0;
      cfg_end1_p1        <= '0;
      cfg_slot_end_p1    <= '0;
      cfg_nii_fold1_p1   <= '0;
      cfg_nii_entry1_p1  <= '0;
      cfg_time_pre_p1    <= '0;
      cfg_time_last_p1   <= '0;
      cfg_time_landed_p1 <= '0;
      cfg_code_p1        <= 1'b0;
    end else if (iterctl_sched_pre) begin
      cfg_s0_p1          <= K_W'(iterctl_sched_cfg.geom.s0);
      cfg_odd_p1         <= iterctl_sched_cfg.geom.s0 != iterctl_sched_cfg.geom.s1;
      cfg_first_len0_p1  <= first_window_len(iterctl_sched_cfg.geom.s0[WIN_LOG-1:0]);
      cfg_first_len1_p1  <= first_window_len(iterctl_sched_cfg.geom.s1[WIN_LOG-1:0]);
      cfg_start0_p1      <= K_W'(iterctl_sched_cfg.geom.s0) - 1'b1;
      cfg_end1_p1        <= iterctl_sched_cfg.geom.w - 1'b1;
      cfg_slot_end_p1    <= K_W'(iterctl_sched_cfg.geom.s0) + K_W'(WIN_LEN - 1);
      cfg_nii_fold1_p1   <= seg1_fold;
      cfg_nii_entry1_p1  <= seg1_entry;
      cfg_time_pre_p1    <= {iterctl_sched_cfg.geom.s0, 1'b0} + TIME_W'(HI_TAIL - PRE_LEAD - 1);
      cfg_time_last_p1   <= {iterctl_sched_cfg.geom.s0, 1'b0} + TIME_W'(HI_TAIL - 1);
      cfg_time_landed_p1 <= {iterctl_sched_cfg.geom.s0, 1'b0} + TIME_W'(HI_TAIL + 1);
      cfg_code_p1        <= iterctl_sched_cfg.code;
    end
  end

  // ===========================================================================
  // Announcement to first slot
  // ===========================================================================

  logic             armed;
  logic [PRE_W-1:0] armed_count;
  logic             launch;
  logic             running;
  logic             gen_active;
  logic             gen_done;

  // the last armed cycle generates slot 0, so its output lands at c0
  assign launch     = armed && (armed_count == PRE_W'(1));
  assign gen_active = launch || running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed       <= 1'b0;
      armed_count <= '0;
    end else if (iterctl_sched_pre) begin
      armed       <= !iterctl_sched_cancel;
      armed_count <= PRE_W'(PRE_LEAD - 1);
    end else if (armed) begin
      armed       <= !launch && !iterctl_sched_cancel;
      armed_count <= armed_count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (launch && !iterctl_sched_cancel) begin
      running <= 1'b1;
    end else if (running && gen_done) begin
      running <= 1'b0;
    end
  end

  // ===========================================================================
  // Half-iteration time, counted from c0
  // ===========================================================================

  logic [TIME_W-1:0] hi_time;
  logic [TIME_W-1:0] time_pre;
  logic [TIME_W-1:0] time_last;
  logic [TIME_W-1:0] time_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_time     <= TIME_MAX;
      time_pre    <= '0;
      time_last   <= '0;
      time_landed <= '0;
    end else if (launch && !iterctl_sched_cancel) begin
      hi_time     <= '0;
      time_pre    <= cfg_time_pre_p1;
      time_last   <= cfg_time_last_p1;
      time_landed <= cfg_time_landed_p1;
    end else if (hi_time != TIME_MAX) begin
      hi_time <= hi_time + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_iterctl_launch <= 1'b0;
    end else begin
      sched_iterctl_launch <= launch && !iterctl_sched_cancel;
    end
  end

  assign sched_iterctl_pre_ok   = !armed && (hi_time >= time_pre);
  assign sched_iterctl_last_out = (hi_time == time_last);
  assign sched_iterctl_landed   = !armed && (hi_time >= time_landed);

  // ===========================================================================
  // Slot counter
  // ===========================================================================

  logic           phase;
  logic [K_W-1:0] slot;
  logic           rd_slot_on;

  assign rd_slot_on = slot < cfg_s0_p1;
  assign gen_done   = phase && (slot == cfg_slot_end_p1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
      slot  <= '0;
    end else if (armed) begin
      phase <= launch;
      slot  <= '0;
    end else if (running) begin
      phase <= !phase;
      if (phase) slot <= slot + 1'b1;
    end
  end

  // ===========================================================================
  // Segment state: segment 0 reads down from S0 - 1, segment 1 up from S0
  // ===========================================================================

  logic [1:0][    K_W-1:0] seg_step;
  logic [1:0]              seg_first;
  logic [1:0][  WIN_W-1:0] win_left;
  logic [1:0][  WIN_W-1:0] win_len;
  logic [1:0]              win_first;
  logic [1:0]              win_inner;
  logic [1:0][ FOLD_W-1:0] nii_fold;
  logic [1:0][ENTRY_W-1:0] nii_entry;
  logic [1:0][  WIN_W-1:0] wr_left;
  logic [1:0][    K_W-1:0] wr_step;
  logic [1:0]              wr_first;

  logic                    rd_fire;
  logic                    rd_win_last;
  logic                    rd_seg_last;
  logic                    rd_nii;
  logic                    wr_fire;

  always_comb begin
    rd_fire     = gen_active && rd_slot_on && !(phase && cfg_odd_p1 && (slot == '0));
    rd_win_last = win_left[phase] == WIN_W'(1);
    rd_seg_last = phase ? (seg_step[1] == cfg_end1_p1) : (seg_step[0] == '0);
    rd_nii      = win_first[phase] && win_inner[phase];
    wr_fire     = gen_active && (wr_left[phase] != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_step  <= '0;
      seg_first <= '0;
      win_left  <= '0;
      win_len   <= '0;
      win_first <= '0;
      win_inner <= '0;
      nii_fold  <= '0;
      nii_entry <= '0;
    end else if (armed && !launch) begin
      seg_step[0]  <= cfg_start0_p1;
      seg_step[1]  <= cfg_s0_p1;
      seg_first    <= 2'b11;
      win_left[0]  <= cfg_first_len0_p1;
      win_left[1]  <= cfg_first_len1_p1;
      win_len[0]   <= cfg_first_len0_p1;
      win_len[1]   <= cfg_first_len1_p1;
      win_first    <= 2'b11;
      win_inner    <= 2'b00;
      nii_fold[0]  <= '0;
      nii_fold[1]  <= cfg_nii_fold1_p1;
      nii_entry[0] <= '0;
      nii_entry[1] <= cfg_nii_entry1_p1;
    end else if (rd_fire) begin
      seg_step[phase]  <= phase ? seg_step[1] + 1'b1 : seg_step[0] - 1'b1;
      seg_first[phase] <= 1'b0;
      if (rd_win_last) begin
        win_left[phase]  <= WIN_W'(WIN_LEN);
        win_len[phase]   <= WIN_W'(WIN_LEN);
        win_first[phase] <= 1'b1;
        win_inner[phase] <= 1'b1;
      end else begin
        win_left[phase]  <= win_left[phase] - 1'b1;
        win_first[phase] <= 1'b0;
      end
      if (rd_nii) begin
        if (nii_entry[phase] == ENTRY_W'(NII_ENTRIES - 1)) begin
          nii_entry[phase] <= '0;
          nii_fold[phase]  <= nii_fold[phase] + 1'b1;
        end else begin
          nii_entry[phase] <= nii_entry[phase] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Write order: a window's steps, last read first, in the slots after its end
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_left  <= '0;
      wr_step  <= '0;
      wr_first <= '0;
    end else if (armed && !launch) begin
      wr_left <= '0;
    end else if (rd_fire && rd_win_last) begin
      wr_left[phase]  <= win_len[phase];
      wr_step[phase]  <= seg_step[phase];
      wr_first[phase] <= 1'b1;
    end else if (wr_fire) begin
      wr_left[phase]  <= wr_left[phase] - 1'b1;
      wr_step[phase]  <= phase ? wr_step[1] - 1'b1 : wr_step[0] + 1'b1;
      wr_first[phase] <= 1'b0;
    end
  end

  // ===========================================================================
  // Step control, at c
  // ===========================================================================

  step_t                 step_next;
  logic  [NII_ROW_W-1:0] nii_row;

  assign nii_row = cfg_code_p1 ? NII_ROW_W'(nii_entry[phase]) + NII_ROW_W'(NII_ENTRIES)
                               : NII_ROW_W'(nii_entry[phase]);

  always_comb begin
    step_next           = '0;
    step_next.valid     = rd_fire && !iterctl_sched_cancel;
    step_next.seg       = phase;
    step_next.seg_first = seg_first[phase];
    step_next.seg_last  = rd_seg_last;
    step_next.win_first = win_first[phase];
    step_next.win_last  = rd_win_last;
    step_next.step      = seg_step[phase];
    step_next.nii_valid = rd_nii;
    step_next.nii_fold  = nii_fold[phase];
    step_next.nii_row   = nii_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_all_step <= '0;
    end else begin
      sched_all_step <= step_next;
    end
  end

  // ===========================================================================
  // Write-step control, at c' and delayed to the write head
  // ===========================================================================

  wstep_t                 wstep_next;
  wstep_t [WSTEP_DELAY:0] wstep_pipe;

  always_comb begin
    wstep_next           = '0;
    wstep_next.valid     = wr_fire;
    wstep_next.seg       = phase;
    wstep_next.win_first = wr_first[phase];
    wstep_next.step      = wr_step[phase];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wstep_pipe <= '0;
    end else begin
      wstep_pipe <= {wstep_pipe[WSTEP_DELAY-1:0], wstep_next};
    end
  end

  assign sched_qpp_wstep = wstep_pipe[WSTEP_DELAY];

endmodule

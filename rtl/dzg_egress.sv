// =============================================================================
// dzg_egress.sv : hard-bit halves, natural-order packing, CRC, status
// =============================================================================

module dzg_egress
  import dzg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   hard_rst_n,
    // output stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic      [      63:0] m_axis_tdata,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tuser,
    input  logic                   regs_all_soft_reset,
    // extrinsic write bus
    input  logic                   xbar_extmem_wr_valid,
    input  logic      [GROUPS-1:0] xbar_extmem_wr_group_en,
    input  logic      [ ROW_W-1:0] xbar_extmem_wr_row,
    input  ext_word_t [    NW-1:0] xbar_extmem_wr_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hi_cfg_t                iterctl_all_hi_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // halves and jobs
    output logic                   egress_iterctl_hb_free,
    output logic                   egress_iterctl_hb_half,
    input  logic                   iterctl_egress_hb_claim,
    input  logic                   iterctl_egress_done,
    input  done_t                  iterctl_egress_job,
    // registers
    output logic                   egress_regs_status_valid,
    output status_t                egress_regs_status,
    output logic                   egress_regs_out_packet
);

  localparam int BEAT_W = 64;
  localparam int LEN_W = $clog2(BEAT_W + 1);
  localparam int FIFO_DEPTH = 8;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FILL_BITS_W = $clog2(BEAT_W);
  localparam int GROUP_SHIFT = $clog2(GROUP_SIZE);

  // ===========================================================================
  // Hard-bit halves
  // ===========================================================================

  logic                        hb_wr_valid_s1_q;
  logic                        hb_wr_half_s1_q;
  logic [GROUPS-1:0]           hb_wr_group_en_s1_q;
  logic [ ROW_W-1:0]           hb_wr_row_s1_q;
  logic [    NW-1:0]           hb_wr_hard_s1_q;
  logic [    NW-1:0][ROWS-1:0] hard_bits_q         [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_wr_valid_s1_q    <= 1'b0;
      hb_wr_half_s1_q     <= 1'b0;
      hb_wr_group_en_s1_q <= '0;
      hb_wr_row_s1_q      <= '0;
    end else begin
      hb_wr_valid_s1_q <= xbar_extmem_wr_valid;
      if (xbar_extmem_wr_valid) begin
        hb_wr_half_s1_q     <= iterctl_all_hi_cfg.hb_half;
        hb_wr_group_en_s1_q <= xbar_extmem_wr_group_en;
        hb_wr_row_s1_q      <= xbar_extmem_wr_row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_extmem_wr_valid) begin
      for (int l = 0; l < NW; l++) hb_wr_hard_s1_q[l] <= xbar_extmem_wr_data[l].hard;
    end
  end

  logic [1:0][NW-1:0] hb_wr_lane_en_s1;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < NW; l++) begin
        hb_wr_lane_en_s1[h][l] = hb_wr_valid_s1_q && (hb_wr_half_s1_q == 1'(h)) &&
                                 hb_wr_group_en_s1_q[l>>GROUP_SHIFT];
      end
    end
  end

  // Bit storage, no reset: every position a job reads is written in its half
  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < NW; l++) begin
        if (hb_wr_lane_en_s1[h][l]) hard_bits_q[h][l][hb_wr_row_s1_q] <= hb_wr_hard_s1_q[l];
      end
    end
  end

  // ===========================================================================
  // Half ownership
  // ===========================================================================

  typedef enum logic [1:0] {
    HALF_FREE     = 2'd0,
    HALF_CLAIMED  = 2'd1,
    HALF_DONE     = 2'd2,
    HALF_DRAINING = 2'd3
  } half_state_e;

  half_state_e [1:0] half_state_q;
  logic              done_valid_s1_q;
  done_t             done_job_s1_q;
  logic              job_start;
  logic              job_half;
  logic              out_pack_release;
  logic              out_pack_release_half;

  logic        [1:0] half_claim;
  logic        [1:0] half_done;
  logic        [1:0] half_drain;
  logic        [1:0] half_release;

  assign egress_iterctl_hb_free = (half_state_q[0] == HALF_FREE) | (half_state_q[1] == HALF_FREE);
  assign egress_iterctl_hb_half = (half_state_q[0] != HALF_FREE);

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_claim[h] = iterctl_egress_hb_claim && egress_iterctl_hb_free &&
                      (egress_iterctl_hb_half == 1'(h));
      half_done[h] = done_valid_s1_q && (done_job_s1_q.hb_half == 1'(h));
      half_drain[h] = job_start && (job_half == 1'(h));
      half_release[h] = out_pack_release && (out_pack_release_half == 1'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1_q <= 1'b0;
      done_job_s1_q   <= '0;
    end else begin
      done_valid_s1_q <= iterctl_egress_done;
      if (iterctl_egress_done) done_job_s1_q <= iterctl_egress_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q <= {HALF_FREE, HALF_FREE};
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (half_claim[h]) half_state_q[h] <= HALF_CLAIMED;
        else if (half_done[h]) half_state_q[h] <= HALF_DONE;
        else if (half_drain[h]) half_state_q[h] <= HALF_DRAINING;
        else if (half_release[h]) half_state_q[h] <= HALF_FREE;
      end
    end
  end

  // ===========================================================================
  // Job records
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [K_FIELD_W-1:0]   k;
    logic [FILL_W-1:0]      fill;
    logic [HALF_W-1:0]      halves;
    crc_sel_e               crc_sel;
    logic [CRC_W-1:0]       crc_poly;
    err_e                   err;
    logic [NLOG_W-1:0]      n_log2;
    logic [K_W-1:0]         w;
    logic [FILL_BITS_W-1:0] crc_lead;
  } job_info_t;

  job_info_t [    1:0] info_q;
  job_info_t           done_info;
  /* verilator lint_off UNUSEDSIGNAL */
  geom_t               done_geom;
  logic      [K_W-1:0] done_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  // The CRC packer is led by zeros so that its last block ends on the last bit
  always_comb begin
    done_geom          = geom_of_k(done_job_s1_q.k[K_W-1:0]);
    done_bits          = done_job_s1_q.k[K_W-1:0] - K_W'(done_job_s1_q.fill);
    done_info.tag      = done_job_s1_q.tag;
    done_info.k        = done_job_s1_q.k;
    done_info.fill     = done_job_s1_q.fill;
    done_info.halves   = done_job_s1_q.halves;
    done_info.crc_sel  = done_job_s1_q.crc_sel;
    done_info.crc_poly = done_job_s1_q.crc_poly;
    done_info.err      = done_job_s1_q.err;
    done_info.n_log2   = done_geom.n_log2;
    done_info.w        = done_geom.w;
    done_info.crc_lead = FILL_BITS_W'(-done_bits[FILL_BITS_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (done_valid_s1_q) begin
      info_q[done_job_s1_q.hb_half] <= done_info;
    end
  end

  // Order of completion, oldest first
  logic [1:0] order_q;
  logic [1:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      if (job_start) begin
        order_q[0] <= order_q[1];
        if (done_valid_s1_q) order_q[order_count_q[1]] <= done_job_s1_q.hb_half;
      end else if (done_valid_s1_q) begin
        order_q[order_count_q[0]] <= done_job_s1_q.hb_half;
      end
      order_count_q <= order_count_q + 2'(done_valid_s1_q) - 2'(job_start);
    end
  end

  assign job_half = order_q[0];

  // ===========================================================================
  // Job sequencing
  // ===========================================================================

  typedef enum logic [1:0] {
    ENGINE_IDLE   = 2'd0,
    ENGINE_WALK   = 2'd1,
    ENGINE_STATUS = 2'd2
  } engine_state_e;

  engine_state_e               engine_state_q;
  logic                        engine_half_q;
  /* verilator lint_off UNUSEDSIGNAL */
  job_info_t                   start_info;
  job_info_t                   engine_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        issue;
  logic                        issue_last;
  logic                        pipe_busy;
  logic                        crc_pack_busy;
  logic                        crc_pack_ready;
  logic          [  CRC_W-1:0] crc_pack_remainder;
  logic          [COUNT_W-1:0] out_pack_count;
  logic                        status_push;

  assign start_info = info_q[job_half];
  assign engine_info = info_q[engine_half_q];
  assign job_start = (engine_state_q == ENGINE_IDLE) && (order_count_q != '0);
  assign status_push = (engine_state_q == ENGINE_STATUS) && !pipe_busy && !crc_pack_busy &&
                       (out_pack_count < COUNT_W'(FIFO_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENGINE_IDLE;
      engine_half_q  <= 1'b0;
    end else begin
      case (engine_state_q)
        ENGINE_IDLE: begin
          if (job_start) begin
            engine_half_q  <= job_half;
            engine_state_q <= (start_info.err == ERR_NONE) ? ENGINE_WALK : ENGINE_STATUS;
          end
        end
        ENGINE_WALK: begin
          if (issue && issue_last) engine_state_q <= ENGINE_STATUS;
        end
        ENGINE_STATUS: begin
          if (status_push) engine_state_q <= ENGINE_IDLE;
        end
        default: engine_state_q <= ENGINE_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Natural-order walk
  // ===========================================================================

  // A run is one lane's share of a bank, at most ROWS bits. Chunks of up to
  // 64 bits are cut from runs, so a chunk never spans two lanes.
  logic [LANE_W-1:0] walk_lane_q;
  logic [LANE_W-1:0] walk_bank_q;
  logic [LANE_W-1:0] walk_bank_last_q;
  logic [LANE_W-1:0] walk_fold_step_q;
  logic [ ROW_W-1:0] walk_row_q;
  logic [   K_W-1:0] walk_run_left_q;
  logic [   K_W-1:0] walk_rest_q;
  logic [   K_W-1:0] walk_run_first_q;
  logic [   K_W-1:0] walk_rest_first_q;

  logic              start_past_bank0;
  logic [   K_W-1:0] start_row;
  logic [   K_W-1:0] start_run;
  logic [  LANE_W:0] start_banks;

  always_comb begin
    start_past_bank0 = K_W'(start_info.fill) >= start_info.w;
    start_row = start_past_bank0 ? K_W'(start_info.fill) - start_info.w : K_W'(start_info.fill);
    start_run = (start_info.w > K_W'(ROWS)) ? K_W'(ROWS) : start_info.w;
    start_banks = (LANE_W + 1)'(1) << start_info.n_log2;
  end

  logic             run_end;
  logic [LEN_W-1:0] issue_len;
  logic             rest_over_rows;
  logic [LEN_W-1:0] credit_need;

  assign run_end        = walk_run_left_q <= K_W'(BEAT_W);
  assign issue_len      = run_end ? LEN_W'(walk_run_left_q) : LEN_W'(BEAT_W);
  assign issue_last     = run_end && (walk_rest_q == '0) && (walk_bank_q == walk_bank_last_q);
  assign rest_over_rows = walk_rest_q > K_W'(ROWS);

  // Every chunk in flight can push one beat, the last one two
  logic chunk_valid_s1_q;
  logic chunk_valid_s2_q;

  // The walk of a checked job waits for the CRC table to run ahead of it
  assign credit_need = LEN_W'(2) + LEN_W'(chunk_valid_s1_q) + LEN_W'(chunk_valid_s2_q);
  assign issue       = (engine_state_q == ENGINE_WALK) && crc_pack_ready &&
                       (LEN_W'(out_pack_count) + credit_need <= LEN_W'(FIFO_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_lane_q       <= '0;
      walk_bank_q       <= '0;
      walk_bank_last_q  <= '0;
      walk_fold_step_q  <= '0;
      walk_row_q        <= '0;
      walk_run_left_q   <= '0;
      walk_rest_q       <= '0;
      walk_run_first_q  <= '0;
      walk_rest_first_q <= '0;
    end else if (job_start) begin
      walk_lane_q       <= LANE_W'(start_past_bank0);
      walk_bank_q       <= LANE_W'(start_past_bank0);
      walk_bank_last_q  <= LANE_W'(start_banks - 1'b1);
      walk_fold_step_q  <= LANE_W'(start_banks);
      walk_row_q        <= ROW_W'(start_row);
      walk_run_left_q   <= start_run - start_row;
      walk_rest_q       <= start_info.w - start_run;
      walk_run_first_q  <= start_run;
      walk_rest_first_q <= start_info.w - start_run;
    end else if (issue) begin
      if (!run_end) begin
        walk_row_q      <= walk_row_q + ROW_W'(BEAT_W);
        walk_run_left_q <= walk_run_left_q - K_W'(BEAT_W);
      end else if (walk_rest_q != '0) begin
        // next fold of the bank
        walk_lane_q     <= walk_lane_q + walk_fold_step_q;
        walk_row_q      <= '0;
        walk_run_left_q <= rest_over_rows ? K_W'(ROWS) : walk_rest_q;
        walk_rest_q     <= rest_over_rows ? walk_rest_q - K_W'(ROWS) : '0;
      end else begin
        // next bank
        walk_bank_q     <= walk_bank_q + 1'b1;
        walk_lane_q     <= walk_bank_q + 1'b1;
        walk_row_q      <= '0;
        walk_run_left_q <= walk_run_first_q;
        walk_rest_q     <= walk_rest_first_q;
      end
    end
  end

  // ===========================================================================
  // Chunk extraction
  // ===========================================================================

  logic [  ROWS-1:0] chunk_lane_bits_s1_q;
  logic [ ROW_W-1:0] chunk_row_s1_q;
  logic [ LEN_W-1:0] chunk_len_s1_q;
  logic              chunk_last_s1_q;
  logic [BEAT_W-1:0] chunk_bits_s2_q;
  logic [ LEN_W-1:0] chunk_len_s2_q;
  logic              chunk_last_s2_q;
  logic [BEAT_W-1:0] chunk_shifted_s1;
  logic [BEAT_W-1:0] chunk_mask_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_s1_q <= 1'b0;
      chunk_valid_s2_q <= 1'b0;
    end else begin
      chunk_valid_s1_q <= issue;
      chunk_valid_s2_q <= chunk_valid_s1_q;
    end
  end

  // lane select
  always_ff @(posedge clk) begin
    if (issue) begin
      chunk_lane_bits_s1_q <= hard_bits_q[engine_half_q][walk_lane_q];
      chunk_row_s1_q       <= walk_row_q;
      chunk_len_s1_q       <= issue_len;
      chunk_last_s1_q      <= issue_last;
    end
  end

  // row offset and length mask
  assign chunk_shifted_s1 = BEAT_W'(chunk_lane_bits_s1_q >> chunk_row_s1_q);

  always_comb begin
    for (int i = 0; i < BEAT_W; i++) chunk_mask_s1[i] = LEN_W'(i) < chunk_len_s1_q;
  end

  always_ff @(posedge clk) begin
    if (chunk_valid_s1_q) begin
      chunk_bits_s2_q <= chunk_shifted_s1 & chunk_mask_s1;
      chunk_len_s2_q  <= chunk_len_s1_q;
      chunk_last_s2_q <= chunk_last_s1_q;
    end
  end

  assign pipe_busy = chunk_valid_s1_q | chunk_valid_s2_q;

  // ===========================================================================
  // Packers
  // ===========================================================================

  logic [     BEAT_W-2:0] pack_bits_q;
  logic [FILL_BITS_W-1:0] pack_fill_q;
  logic [     BEAT_W-2:0] crc_bits_q;
  logic [FILL_BITS_W-1:0] crc_fill_q;
  logic [   2*BEAT_W-1:0] pack_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   2*BEAT_W-1:0] crc_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        LEN_W:0] pack_sum;
  logic [        LEN_W:0] crc_sum;
  logic                   pack_full;
  logic                   crc_full;

  always_comb begin
    pack_wide = {{(BEAT_W + 1) {1'b0}}, pack_bits_q} |
                ({{BEAT_W{1'b0}}, chunk_bits_s2_q} << pack_fill_q);
    crc_wide  = {{(BEAT_W + 1) {1'b0}}, crc_bits_q} |
                ({{BEAT_W{1'b0}}, chunk_bits_s2_q} << crc_fill_q);
    pack_sum = (LEN_W + 1)'(pack_fill_q) + (LEN_W + 1)'(chunk_len_s2_q);
    crc_sum = (LEN_W + 1)'(crc_fill_q) + (LEN_W + 1)'(chunk_len_s2_q);
    pack_full = pack_sum >= (LEN_W + 1)'(BEAT_W);
    crc_full = crc_sum >= (LEN_W + 1)'(BEAT_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_bits_q <= '0;
      pack_fill_q <= '0;
      crc_bits_q  <= '0;
      crc_fill_q  <= '0;
    end else if (job_start) begin
      pack_bits_q <= '0;
      pack_fill_q <= '0;
      crc_bits_q  <= '0;
      crc_fill_q  <= start_info.crc_lead;
    end else if (chunk_valid_s2_q) begin
      if (chunk_last_s2_q) begin
        pack_bits_q <= '0;
        pack_fill_q <= '0;
      end else if (pack_full) begin
        pack_bits_q <= pack_wide[2*BEAT_W-2:BEAT_W];
        pack_fill_q <= FILL_BITS_W'(pack_sum - (LEN_W + 1)'(BEAT_W));
      end else begin
        pack_bits_q <= pack_wide[BEAT_W-2:0];
        pack_fill_q <= FILL_BITS_W'(pack_sum);
      end

      if (crc_full) begin
        crc_bits_q <= crc_wide[2*BEAT_W-2:BEAT_W];
        crc_fill_q <= FILL_BITS_W'(crc_sum - (LEN_W + 1)'(BEAT_W));
      end else begin
        crc_bits_q <= crc_wide[BEAT_W-2:0];
        crc_fill_q <= FILL_BITS_W'(crc_sum);
      end
    end
  end

  // ===========================================================================
  // CRC and status
  // ===========================================================================

  logic                      start_crc_checked;
  logic                      crc_job_q;
  logic                      crc_start;
  logic                      crc_block_valid;
  status_t                   status_word;
  logic    [1:0]             pack_out_push;
  logic    [1:0][BEAT_W-1:0] pack_out_data;
  logic    [1:0][ TAG_W-1:0] pack_out_tag;
  logic    [1:0][   K_W-1:0] pack_out_k;

  // Jobs without a CRC leave the remainder engine idle
  assign start_crc_checked = (start_info.crc_sel == CRC_SEL_A) || (start_info.crc_sel == CRC_SEL_B);
  assign crc_start = job_start && (start_info.err == ERR_NONE) && start_crc_checked;
  assign crc_block_valid = chunk_valid_s2_q && crc_full && crc_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_job_q <= 1'b0;
    end else if (job_start) begin
      crc_job_q <= start_crc_checked;
    end
  end

  dzg_egress_crc u_crc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pack_crc_start      (crc_start),
      .pack_crc_poly       (start_info.crc_poly),
      .pack_crc_block_valid(crc_block_valid),
      .pack_crc_block      (crc_wide[BEAT_W-1:0]),
      .crc_pack_busy       (crc_pack_busy),
      .crc_pack_ready      (crc_pack_ready),
      .crc_pack_remainder  (crc_pack_remainder)
  );

  // Rejected jobs report no half-iterations and no CRC verdict
  always_comb begin
    status_word     = '0;
    status_word.tag = engine_info.tag;
    status_word.k   = engine_info.k;
    status_word.err = engine_info.err;
    if (engine_info.err == ERR_NONE) begin
      status_word.halves = engine_info.halves;
      status_word.crc_checked = (engine_info.crc_sel == CRC_SEL_A) ||
                                (engine_info.crc_sel == CRC_SEL_B);
      status_word.crc_pass = status_word.crc_checked && (crc_pack_remainder == '0);
    end
  end

  always_comb begin
    pack_out_push[0] = status_push || (chunk_valid_s2_q && (pack_full || chunk_last_s2_q));
    pack_out_push[1] = chunk_valid_s2_q && chunk_last_s2_q && (pack_sum > (LEN_W + 1)'(BEAT_W));
    pack_out_data[0] = status_push ? BEAT_W'(status_word) : pack_wide[BEAT_W-1:0];
    pack_out_data[1] = pack_wide[2*BEAT_W-1:BEAT_W];
    for (int h = 0; h < 2; h++) begin
      pack_out_tag[h] = info_q[h].tag;
      pack_out_k[h]   = info_q[h].k[K_W-1:0];
    end
  end

  dzg_egress_out #(
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hard_rst_n              (hard_rst_n),
      .regs_all_soft_reset     (regs_all_soft_reset),
      .pack_out_push           (pack_out_push),
      .pack_out_data           (pack_out_data),
      .pack_out_user           (status_push),
      .pack_out_half           (engine_half_q),
      .out_pack_count          (out_pack_count),
      .pack_out_tag            (pack_out_tag),
      .pack_out_k              (pack_out_k),
      .out_pack_release        (out_pack_release),
      .out_pack_release_half   (out_pack_release_half),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (m_axis_tready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tuser            (m_axis_tuser),
      .egress_regs_status_valid(egress_regs_status_valid),
      .egress_regs_status      (egress_regs_status),
      .egress_regs_out_packet  (egress_regs_out_packet)
  );

endmodule

// =============================================================================
// dzg_llrbuf.sv : ping-pong LLR halves with per-worker prefetch
// =============================================================================

module dzg_llrbuf
  import dzg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                             llrbuf_ingress_free,
    output logic                             llrbuf_ingress_half,
    input  logic                             ingress_llrbuf_claim,
    input  logic                             ingress_llrbuf_wr_valid,
    input  logic                             ingress_llrbuf_wr_half,
    input  logic [    LANE_W-1:0]            ingress_llrbuf_wr_lane,
    input  logic [LLR_ADDR_W-1:0]            ingress_llrbuf_wr_addr,
    input  logic [LLR_WORD_W-1:0]            ingress_llrbuf_wr_data,
    input  logic                             ingress_llrbuf_tail_valid,
    input  logic                             ingress_llrbuf_tail_half,
    input  logic [     TAILS-1:0][LLR_W-1:0] ingress_llrbuf_tails,

    input logic iterctl_llrbuf_release,
    input logic iterctl_llrbuf_release_half,

    input logic    iterctl_all_hi_pre,
    // verilator lint_off UNUSEDSIGNAL
    input hi_cfg_t iterctl_all_hi_cfg,
    input step_t   sched_all_step,
    // verilator lint_on UNUSEDSIGNAL

    output logic [NW-1:0][LLR_W-1:0]            llrbuf_siso_sys,
    output logic [NW-1:0][LLR_W-1:0]            llrbuf_siso_par,
    output logic [   1:0][TAILS-1:0][LLR_W-1:0] llrbuf_tail_tails
);

  localparam int LANE_WORDS = ROWS / WORD_ROWS;
  localparam int LWORD_W = $clog2(LANE_WORDS);
  localparam int SLOT_SYS = 0;
  localparam int SLOT_PAR = 1;
  localparam int INIT_READS = 5;
  localparam int DELIVER_STAGES = IN_LAT - 1;

  typedef enum logic [1:0] {
    HALF_FREE     = 2'd0,
    HALF_LOADING  = 2'd1,
    HALF_DECODING = 2'd2
  } half_state_e;

  typedef struct packed {
    logic [FOLD_W-1:0]  fold;
    logic [LWORD_W-1:0] lane_word;
  } word_place_t;

  typedef struct packed {
    logic        valid;
    logic        seg;
    logic        slot;
    word_place_t place;
    logic        tag;
  } word_req_t;

  typedef struct packed {
    logic              valid;
    logic              seg;
    logic              slot;
    logic [FOLD_W-1:0] fold;
    logic              tag;
  } word_load_t;

  typedef struct packed {
    logic       valid;
    logic       seg;
    logic [4:0] row;
  } deliver_t;

  // The read schedule below lands each word between the last use of the old
  // word's second-last row and the first use of the new word, which holds for
  // these two latencies only.
  if ((IN_LAT < 4) || (IN_LAT > 5)) begin : g_in_lat_check
    $error("dzg_llrbuf: read schedule needs IN_LAT of 4 or 5");
  end

  // ===========================================================================
  // Half ownership
  // ===========================================================================

  half_state_e half_state_q[2];

  assign llrbuf_ingress_free = (half_state_q[0] == HALF_FREE) || (half_state_q[1] == HALF_FREE);
  assign llrbuf_ingress_half = (half_state_q[0] == HALF_FREE) ? 1'b0 : 1'b1;

  for (genvar h = 0; h < 2; h++) begin : g_half_state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_state_q[h] <= HALF_FREE;
      end else if (iterctl_llrbuf_release && (iterctl_llrbuf_release_half == 1'(h))) begin
        half_state_q[h] <= HALF_FREE;
      end else if (ingress_llrbuf_claim && (llrbuf_ingress_half == 1'(h))) begin
        half_state_q[h] <= HALF_LOADING;
      end else if (iterctl_all_hi_pre && (iterctl_all_hi_cfg.llr_half == 1'(h))
                   && (half_state_q[h] == HALF_LOADING)) begin
        half_state_q[h] <= HALF_DECODING;
      end
    end
  end

  // ===========================================================================
  // Tails
  // ===========================================================================

  logic [1:0][TAILS-1:0][LLR_W-1:0] tails_q;

  for (genvar h = 0; h < 2; h++) begin : g_tails
    always_ff @(posedge clk) begin
      if (ingress_llrbuf_tail_valid && (ingress_llrbuf_tail_half == 1'(h))) begin
        tails_q[h] <= ingress_llrbuf_tails;
      end
    end
  end

  assign llrbuf_tail_tails = tails_q;

  // ===========================================================================
  // Half-iteration setup
  // ===========================================================================

  logic                         code_q;
  logic                         sys_en_q;
  logic                         llr_half_q;
  logic        [    NLOG_W-1:0] n_log2_q;
  logic        [     SEG_W-1:0] s0_q;
  logic        [INIT_READS-1:0] init_q;
  logic        [     SEG_W-1:0] s0_below;
  word_place_t                  seg0_start;
  word_place_t                  seg1_start;

  // Fold and lane word of a sub-block row, by comparison with the fold
  // boundaries
  function automatic word_place_t place_of_row(input logic [SEG_W-1:0] row);
    word_place_t             place;
    logic        [SEG_W-1:0] rest;
    place.fold = '0;
    rest       = row;
    for (int f = 1; f < FOLDS; f++) begin
      if (int'(row) >= f * ROWS) begin
        place.fold = FOLD_W'(f);
        rest       = SEG_W'(int'(row) - f * ROWS);
      end
    end
    place.lane_word = LWORD_W'(rest >> 4);
    return place;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
    end else begin
      init_q <= {init_q[INIT_READS-2:0], iterctl_all_hi_pre};
    end
  end

  always_ff @(posedge clk) begin
    if (iterctl_all_hi_pre) begin
      code_q     <= iterctl_all_hi_cfg.code;
      sys_en_q   <= !iterctl_all_hi_cfg.code && iterctl_all_hi_cfg.first_of_job;
      llr_half_q <= iterctl_all_hi_cfg.llr_half;
      n_log2_q   <= iterctl_all_hi_cfg.geom.n_log2;
      s0_q       <= iterctl_all_hi_cfg.geom.s0;
    end
  end

  // Segment 0 starts on the word of row S0 - 1, which it shares with segment 1
  // unless S0 is a multiple of 16
  assign s0_below   = s0_q - SEG_W'(1);
  assign seg0_start = place_of_row(s0_below);
  assign seg1_start = place_of_row(s0_q);

  // ===========================================================================
  // Read requests
  // ===========================================================================

  word_place_t [1:0] seg_place_q;
  logic              step_word_end;
  logic              step_word_row;
  word_place_t       next_place;
  word_req_t         trig_req;
  word_req_t         par_delay_q   [2];
  word_req_t         req;

  // Segment 0 runs down and leaves a word on row 0, segment 1 runs up and
  // leaves it on row 15. That step announces the next word of its segment.
  assign step_word_row = sched_all_step.seg ? (sched_all_step.step[3:0] == 4'hF)
                                            : (sched_all_step.step[3:0] == 4'h0);
  assign step_word_end = sched_all_step.valid && step_word_row && !sched_all_step.seg_last;

  always_comb begin
    next_place = seg_place_q[sched_all_step.seg];
    if (sched_all_step.seg) begin
      if (next_place.lane_word == LWORD_W'(LANE_WORDS - 1)) begin
        next_place.fold      = next_place.fold + FOLD_W'(1);
        next_place.lane_word = '0;
      end else begin
        next_place.lane_word = next_place.lane_word + LWORD_W'(1);
      end
    end else begin
      if (next_place.lane_word == '0) begin
        next_place.fold      = next_place.fold - FOLD_W'(1);
        next_place.lane_word = LWORD_W'(LANE_WORDS - 1);
      end else begin
        next_place.lane_word = next_place.lane_word - LWORD_W'(1);
      end
    end
  end

  always_comb begin
    trig_req       = '0;
    trig_req.valid = step_word_end;
    trig_req.seg   = sched_all_step.seg;
    trig_req.place = next_place;
    trig_req.tag   = !sched_all_step.step[4];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_place_q <= '0;
    end else if (init_q[0]) begin
      seg_place_q[0] <= seg0_start;
      seg_place_q[1] <= seg1_start;
    end else if (step_word_end) begin
      seg_place_q[sched_all_step.seg] <= next_place;
    end
  end

  // The parity word is read two cycles after the systematic one, so that the
  // reads of segment 0 stay on odd cycles of the half-iteration and those of
  // segment 1 on even ones.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_delay_q[0] <= '0;
      par_delay_q[1] <= '0;
    end else begin
      par_delay_q[0]      <= trig_req;
      par_delay_q[0].slot <= 1'(SLOT_PAR);
      par_delay_q[1]      <= par_delay_q[0];
    end
  end

  // Initial words: segment 0 systematic, parity, then segment 1
  always_comb begin
    req = '0;
    if (init_q[1]) begin
      req.valid = sys_en_q;
      req.seg   = 1'b0;
      req.slot  = 1'(SLOT_SYS);
      req.place = seg_place_q[0];
      req.tag   = s0_below[4];
    end else if (init_q[2]) begin
      req.valid = 1'b1;
      req.seg   = 1'b0;
      req.slot  = 1'(SLOT_PAR);
      req.place = seg_place_q[0];
      req.tag   = s0_below[4];
    end else if (init_q[3]) begin
      req.valid = sys_en_q;
      req.seg   = 1'b1;
      req.slot  = 1'(SLOT_SYS);
      req.place = seg_place_q[1];
      req.tag   = s0_q[4];
    end else if (init_q[4]) begin
      req.valid = 1'b1;
      req.seg   = 1'b1;
      req.slot  = 1'(SLOT_PAR);
      req.place = seg_place_q[1];
      req.tag   = s0_q[4];
    end else if (trig_req.valid && sys_en_q) begin
      req      = trig_req;
      req.slot = 1'(SLOT_SYS);
    end else if (par_delay_q[1].valid) begin
      req = par_delay_q[1];
    end
  end

  // ===========================================================================
  // RAM access
  // ===========================================================================

  logic                        rd_valid_q;
  logic       [        NW-1:0] rd_lane_en_q;
  logic       [LLR_ADDR_W-1:0] rd_addr_q;
  word_load_t                  rd_load_q;
  word_load_t                  ld_load_q;
  logic       [LLR_ADDR_W-1:0] req_base;

  always_comb begin
    if (req.slot == 1'(SLOT_SYS)) req_base = '0;
    else if (code_q) req_base = LLR_ADDR_W'(2 * LANE_WORDS);
    else req_base = LLR_ADDR_W'(LANE_WORDS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_load_q  <= '0;
      ld_load_q  <= '0;
    end else begin
      rd_valid_q <= req.valid;
      rd_load_q <= '{
          valid: req.valid,
          seg: req.seg,
          slot: req.slot,
          fold: req.place.fold,
          tag: req.tag
      };
      ld_load_q <= rd_load_q;
    end
  end

  // Every worker reads the same address in its own lane of the fold
  always_ff @(posedge clk) begin
    if (req.valid) begin
      rd_addr_q <= req_base + LLR_ADDR_W'(req.place.lane_word);
      for (int lane = 0; lane < NW; lane++) begin
        rd_lane_en_q[lane] <= ((lane >> n_log2_q) == int'(req.place.fold));
      end
    end
  end

  logic [1:0][NW-1:0]                 ram_wr_en;
  logic [1:0][NW-1:0]                 ram_rd_en;
  logic [1:0][NW-1:0][LLR_WORD_W-1:0] ram_rdata;

  for (genvar h = 0; h < 2; h++) begin : g_ram_half
    for (genvar lane = 0; lane < NW; lane++) begin : g_ram_lane
      assign ram_wr_en[h][lane] = ingress_llrbuf_wr_valid && (ingress_llrbuf_wr_half == 1'(h))
                                  && (ingress_llrbuf_wr_lane == LANE_W'(lane));
      assign ram_rd_en[h][lane] = rd_valid_q && (llr_half_q == 1'(h)) && rd_lane_en_q[lane];

      dzg_ram_sp #(
          .DEPTH(LLR_WORDS),
          .WIDTH(LLR_WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_wr_en[h][lane] || ram_rd_en[h][lane]),
          .we   (ram_wr_en[h][lane]),
          .addr (ram_wr_en[h][lane] ? ingress_llrbuf_wr_addr : rd_addr_q),
          .wdata(ingress_llrbuf_wr_data),
          .rdata(ram_rdata[h][lane])
      );
    end
  end

  // ===========================================================================
  // Word buffers
  // ===========================================================================

  // Each worker keeps one word per segment and slot, and the last row of the
  // word before it in the segment's direction (row 0 going down, row 15 going
  // up). A word is replaced up to two cycles before its predecessor's last row
  // leaves, and that row is then taken from the tail.
  logic [   1:0][           1:0][NW-1:0][WORD_ROWS-1:0][LLR_W-1:0] buf_q;
  logic [   1:0][           1:0][NW-1:0][    LLR_W-1:0]            buf_tail_q;
  logic [   1:0][           1:0]                                   buf_tag_q;
  logic [NW-1:0][LLR_WORD_W-1:0]                                   ld_data;
  logic [   3:0]                                                   ld_tail_row;

  for (genvar worker = 0; worker < NW; worker++) begin : g_ld_route
    localparam int WorkerInGroup = worker % GROUP_SIZE;
    localparam int GroupShift = $clog2(GROUP_SIZE);

    always_comb begin
      int lane;
      int group;
      lane            = (int'(ld_load_q.fold) << n_log2_q) + worker;
      group           = lane >> GroupShift;
      ld_data[worker] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group == g) ld_data[worker] = ram_rdata[llr_half_q][g*GROUP_SIZE+WorkerInGroup];
      end
    end
  end

  assign ld_tail_row = ld_load_q.seg ? 4'(WORD_ROWS - 1) : 4'd0;

  always_ff @(posedge clk) begin
    if (ld_load_q.valid) begin
      buf_tag_q[ld_load_q.seg][ld_load_q.slot] <= ld_load_q.tag;
      for (int worker = 0; worker < NW; worker++) begin
        buf_q[ld_load_q.seg][ld_load_q.slot][worker] <= ld_data[worker];
        buf_tail_q[ld_load_q.seg][ld_load_q.slot][worker] <=
            buf_q[ld_load_q.seg][ld_load_q.slot][worker][ld_tail_row];
      end
    end
  end

  // ===========================================================================
  // Delivery
  // ===========================================================================

  deliver_t deliver_q[DELIVER_STAGES];
  deliver_t deliver_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DELIVER_STAGES; s++) deliver_q[s] <= '0;
    end else begin
      deliver_q[0] <= '{
          valid: sched_all_step.valid,
          seg: sched_all_step.seg,
          row: sched_all_step.step[4:0]
      };
      for (int s = 1; s < DELIVER_STAGES; s++) deliver_q[s] <= deliver_q[s-1];
    end
  end

  assign deliver_last = deliver_q[DELIVER_STAGES-1];

  always_ff @(posedge clk) begin
    if (deliver_last.valid) begin
      for (int worker = 0; worker < NW; worker++) begin
        for (int slot = 0; slot < 2; slot++) begin
          logic [LLR_W-1:0] value;
          if (buf_tag_q[deliver_last.seg][slot] == deliver_last.row[4]) begin
            value = buf_q[deliver_last.seg][slot][worker][deliver_last.row[3:0]];
          end else begin
            value = buf_tail_q[deliver_last.seg][slot][worker];
          end
          if (slot == SLOT_SYS) llrbuf_siso_sys[worker] <= value;
          else llrbuf_siso_par[worker] <= value;
        end
      end
    end
  end

endmodule

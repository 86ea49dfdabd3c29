// =============================================================================
// dzg_polar_construct_build.sv : two-pass map construction pipeline
// =============================================================================

module dzg_polar_construct_build
  import dzg_polar_pkg::*;
  import dzg_polar_table::*;
(
    input logic clk,
    input logic rst_n,
    input logic construct_build_start,
    input logic [NLOG_W-1:0] construct_build_n_log,
    input logic [E_W-1:0] construct_build_e,
    input logic [K_W-1:0] construct_build_k,
    input logic construct_build_pc,
    input logic construct_build_pc_wm,
    input rm_mode_e construct_build_mode,
    output logic build_construct_done,
    output logic build_map_wr_valid,
    output logic [NMAX_LOG-$clog2(ROW_ENTRIES)-1:0] build_map_wr_row,
    output leaf_type_e [ROW_ENTRIES-1:0] build_map_wr_types,
    output logic [NMAX_LOG-1:1] build_map_wr_rate0_valid,
    output logic [NMAX_LOG-1:1][(ROW_ENTRIES/2)-1:0] build_map_wr_rate0_flags
);

  localparam int LaneW = $clog2(ROW_ENTRIES);
  localparam int RowW = NMAX_LOG - LaneW;
  localparam int PosW = LEAF_W;
  localparam int SizeW = NMAX_LOG + 1;
  localparam int CountW = K_W + 1;
  localparam int PrefixW = LaneW + 1;
  localparam int WeightW = $clog2(NMAX_LOG + 1);
  localparam int MathW = E_W + 4;
  localparam int HighStage = LaneW + 1;

  // job fields that construction reads
  typedef struct packed {
    logic [NLOG_W-1:0] n_log;
    logic [E_W-1:0]    e;
    logic [K_W-1:0]    k;
    logic              pc;
    logic              pc_wm;
    rm_mode_e          mode;
  } job_t;

  typedef enum logic {
    PASS_SELECT = 1'b0,
    PASS_MARK   = 1'b1
  } pass_e;

  // a lane of the K most reliable entries, for the lowest weight
  typedef struct packed {
    logic               valid;
    logic [WeightW-1:0] weight;
    logic [LaneW-1:0]   lane;
  } candidate_t;

  function automatic logic [PosW-1:0] deinterleave(input logic [PosW-1:0] pos,
                                                   input logic [NLOG_W-1:0] n_log);
    logic [PosW-1:0] result;
    result = pos;
    for (int n = N_MIN_LOG; n <= NMAX_LOG; n++) begin
      if (n_log == NLOG_W'(n)) result[n-1-:N_MIN_LOG] = pattern_inverse(pos[n-1-:N_MIN_LOG]);
    end
    return result;
  endfunction

  function automatic logic [WeightW-1:0] row_weight(input logic [PosW-1:0] pos);
    logic [WeightW-1:0] count;
    count = '0;
    for (int b = 0; b < PosW; b++) count = count + WeightW'(pos[b]);
    return count;
  endfunction

  // earlier entry a wins a tie, so the most reliable is kept
  function automatic candidate_t pick(input candidate_t a, input candidate_t b);
    if (b.valid && (!a.valid || (b.weight < a.weight))) return b;
    return a;
  endfunction

  // ===========================================================================
  // Job fields and rate-matching bounds
  // ===========================================================================

  job_t                    job_q;
  logic                    setup_q;
  logic        [SizeW-1:0] low_bound_q;
  logic        [SizeW-1:0] high_bound_q;
  logic        [SizeW-1:0] t_bound_q;
  logic        [ RowW-1:0] last_row;
  logic        [ RowW-1:0] start_last_row;
  logic        [SizeW-1:0] size;
  logic                    punct;
  logic                    shorten;
  logic signed [MathW-1:0] size_m;
  logic signed [MathW-1:0] e_m;
  logic signed [MathW-1:0] t_m;
  logic        [SizeW-1:0] low_bound;
  logic        [SizeW-1:0] high_bound;

  always_ff @(posedge clk) begin
    if (construct_build_start) begin
      job_q <= job_t'{
          n_log: construct_build_n_log,
          e: construct_build_e,
          k: construct_build_k,
          pc: construct_build_pc,
          pc_wm: construct_build_pc_wm,
          mode: construct_build_mode
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= construct_build_start;
    end
  end

  assign start_last_row =
      RowW'(((RowW + 1)'(1) << (construct_build_n_log - NLOG_W'(LaneW))) - 1'b1);
  assign last_row = RowW'(((RowW + 1)'(1) << (job_q.n_log - NLOG_W'(LaneW))) - 1'b1);

  // T of the puncturing rule, from constants and shifts
  always_comb begin
    size    = SizeW'(1) << job_q.n_log;
    punct   = job_q.mode == RM_PUNCT;
    shorten = job_q.mode == RM_SHORTEN;
    size_m  = MathW'(size);
    e_m     = MathW'(job_q.e);

    if ((e_m <<< 2) >= ((size_m <<< 1) + size_m)) begin
      t_m = (((size_m <<< 1) + size_m) - (e_m <<< 1) + MathW'(3)) >>> 2;
    end else begin
      t_m = (((size_m <<< 3) + size_m) - (e_m <<< 2) + MathW'(15)) >>> 4;
    end
    if (!punct || (t_m < 0)) t_m = '0;

    low_bound  = '0;
    high_bound = size;
    if (punct && (e_m < size_m)) low_bound = SizeW'(size_m - e_m);
    if (shorten && (e_m < size_m)) high_bound = SizeW'(e_m);
  end

  always_ff @(posedge clk) begin
    if (setup_q) begin
      low_bound_q  <= low_bound;
      high_bound_q <= high_bound;
      t_bound_q    <= SizeW'(t_m);
    end
  end

  // ===========================================================================
  // Row issue: Q^N from the most reliable row down, then natural rows up
  // ===========================================================================

  // One idle cycle between the passes lets the weight search of the last
  // select row finish before the first mark row reads it.

  logic                  issue_valid_q;
  logic                  issue_gap_q;
  pass_e                 issue_pass_q;
  logic       [RowW-1:0] issue_row_q;
  table_row_t            rom_build_sequence;
  table_row_t            rom_build_rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_gap_q   <= 1'b0;
      issue_pass_q  <= PASS_SELECT;
      issue_row_q   <= '0;
    end else if (construct_build_start) begin
      issue_valid_q <= 1'b1;
      issue_pass_q  <= PASS_SELECT;
      issue_row_q   <= start_last_row;
    end else if (issue_gap_q) begin
      issue_gap_q   <= 1'b0;
      issue_valid_q <= 1'b1;
    end else if (issue_valid_q) begin
      if (issue_pass_q == PASS_SELECT) begin
        if (issue_row_q == '0) begin
          issue_pass_q  <= PASS_MARK;
          issue_gap_q   <= 1'b1;
          issue_valid_q <= 1'b0;
        end else begin
          issue_row_q <= issue_row_q - 1'b1;
        end
      end else begin
        if (issue_row_q == last_row) issue_valid_q <= 1'b0;
        else issue_row_q <= issue_row_q + 1'b1;
      end
    end
  end

  dzg_polar_construct_rom u_rom (
      .build_rom_n_log   (job_q.n_log),
      .build_rom_row     (issue_row_q),
      .rom_build_sequence(rom_build_sequence),
      .rom_build_rank    (rom_build_rank)
  );

  // ===========================================================================
  // E1: positions, ranks and rate-matching freeze
  // ===========================================================================

  logic                                      e1_valid_q;
  pass_e                                     e1_pass_q;
  logic       [       RowW-1:0]              e1_row_q;
  table_row_t                                e1_word_q;
  logic       [ROW_ENTRIES-1:0][   PosW-1:0] e1_pos;
  logic       [ROW_ENTRIES-1:0][   PosW-1:0] e1_rank;
  logic       [ROW_ENTRIES-1:0][   PosW-1:0] e1_deint;
  logic       [ROW_ENTRIES-1:0]              e1_usable;
  logic       [ROW_ENTRIES-1:0][WeightW-1:0] e1_weight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= issue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_q) begin
      e1_pass_q <= issue_pass_q;
      e1_row_q  <= issue_row_q;
      e1_word_q <= (issue_pass_q == PASS_SELECT) ? rom_build_sequence : rom_build_rank;
    end
  end

  // Lanes of the select pass are in walk order, lane 0 the most reliable.
  always_comb begin
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      if (e1_pass_q == PASS_SELECT) begin
        e1_pos[lane]  = e1_word_q[ROW_ENTRIES-1-lane][PosW-1:0];
        e1_rank[lane] = {e1_row_q, LaneW'(ROW_ENTRIES - 1 - lane)};
      end else begin
        e1_pos[lane]  = {e1_row_q, LaneW'(lane)};
        e1_rank[lane] = e1_word_q[lane][PosW-1:0];
      end
      e1_deint[lane] = deinterleave(e1_pos[lane], job_q.n_log);
      e1_usable[lane] = (SizeW'(e1_deint[lane]) >= low_bound_q)
          && (SizeW'(e1_deint[lane]) < high_bound_q) && (SizeW'(e1_pos[lane]) >= t_bound_q);
      e1_weight[lane] = row_weight(e1_pos[lane]);
    end
  end

  // ===========================================================================
  // E2: count and capture (select), leaf types (mark)
  // ===========================================================================

  logic                                 e2_valid_q;
  pass_e                                e2_pass_q;
  logic  [       RowW-1:0]              e2_row_q;
  logic  [ROW_ENTRIES-1:0][   PosW-1:0] e2_rank_q;
  logic  [ROW_ENTRIES-1:0]              e2_usable_q;
  logic  [ROW_ENTRIES-1:0][WeightW-1:0] e2_weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      e2_pass_q   <= e1_pass_q;
      e2_row_q    <= e1_row_q;
      e2_rank_q   <= e1_rank;
      e2_usable_q <= e1_usable;
      e2_weight_q <= e1_weight;
    end
  end

  // Select: left_q counts down the Q_I entries still to be found. The entry
  // that brings it to zero is the least reliable of Q_I and sets the rank
  // threshold. With n_PC = 3, it and the next one or two up are PC entries.
  logic [     CountW-1:0]              left_q;
  logic [       PosW-1:0]              rank_min_q;
  logic [       N_PC-1:0]              pc_valid_q;
  logic [       N_PC-1:0][   PosW-1:0] pc_rank_q;
  logic                                select_step;
  logic [    PrefixW-1:0]              running;
  logic [ROW_ENTRIES-1:0][PrefixW-1:0] prefix;
  logic [ROW_ENTRIES-1:0]              hit_last;
  logic [ROW_ENTRIES-1:0]              hit_second;
  logic [ROW_ENTRIES-1:0]              hit_third;
  logic [ROW_ENTRIES-1:0]              in_top;
  logic [       PosW-1:0]              rank_last;
  logic [       PosW-1:0]              rank_second;
  logic [       PosW-1:0]              rank_third;
  logic [     CountW-1:0]              left_next;

  assign select_step = e2_valid_q && (e2_pass_q == PASS_SELECT);

  always_comb begin
    rank_last = '0;
    rank_second = '0;
    rank_third = '0;
    running = '0;
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      running = running + PrefixW'(e2_usable_q[lane]);
      prefix[lane] = running;
      hit_last[lane] = e2_usable_q[lane] && (CountW'(prefix[lane]) == left_q);
      hit_second[lane] = e2_usable_q[lane] && (CountW'(prefix[lane]) + CountW'(1) == left_q);
      hit_third[lane] = e2_usable_q[lane] && (CountW'(prefix[lane]) + CountW'(2) == left_q);
      in_top[lane] = e2_usable_q[lane] && (CountW'(prefix[lane]) + CountW'(N_PC) <= left_q);
      rank_last |= hit_last[lane] ? e2_rank_q[lane] : '0;
      rank_second |= hit_second[lane] ? e2_rank_q[lane] : '0;
      rank_third |= hit_third[lane] ? e2_rank_q[lane] : '0;
    end
    left_next = (left_q > CountW'(prefix[ROW_ENTRIES-1]))
        ? left_q - CountW'(prefix[ROW_ENTRIES-1]) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q     <= '0;
      rank_min_q <= '0;
      pc_valid_q <= '0;
      pc_rank_q  <= '0;
    end else if (setup_q) begin
      left_q     <= CountW'(job_q.k) + (job_q.pc ? CountW'(N_PC) : '0);
      rank_min_q <= '0;
      pc_valid_q <= '0;
    end else if (select_step) begin
      left_q <= left_next;
      if (|hit_last) begin
        rank_min_q <= rank_last;
        if (job_q.pc) begin
          pc_valid_q[0] <= 1'b1;
          pc_rank_q[0]  <= rank_last;
        end
      end
      if (job_q.pc && (|hit_second)) begin
        pc_valid_q[1] <= 1'b1;
        pc_rank_q[1]  <= rank_second;
      end
      if (job_q.pc && !job_q.pc_wm && (|hit_third)) begin
        pc_valid_q[2] <= 1'b1;
        pc_rank_q[2]  <= rank_third;
      end
    end
  end

  // Minimum weight: the lanes of a select row in the K most reliable go to
  // E3, where the row's lowest weight is found and kept when it is lower
  // than every one before.
  logic                                        wm_e3_valid_q;
  logic       [         RowW-1:0]              wm_e3_row_q;
  logic       [  ROW_ENTRIES-1:0]              wm_e3_eligible_q;
  logic       [  ROW_ENTRIES-1:0][WeightW-1:0] wm_e3_weight_q;
  candidate_t [  ROW_ENTRIES-1:0]              lane_candidate;
  candidate_t [ROW_ENTRIES/2-1:0]              pair_best;
  candidate_t [ROW_ENTRIES/4-1:0]              quad_best;
  candidate_t                                  row_best;
  logic                                        wm_valid_q;
  logic       [      WeightW-1:0]              wm_weight_q;
  logic       [         PosW-1:0]              wm_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_e3_valid_q <= 1'b0;
    end else begin
      wm_e3_valid_q <= select_step && job_q.pc_wm;
    end
  end

  always_ff @(posedge clk) begin
    if (select_step) begin
      wm_e3_row_q      <= e2_row_q;
      wm_e3_eligible_q <= in_top;
      wm_e3_weight_q   <= e2_weight_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      lane_candidate[lane] = candidate_t'{
          wm_e3_eligible_q[lane],
          wm_e3_weight_q[lane],
          LaneW'(lane)
      };
    end
    for (int pair = 0; pair < ROW_ENTRIES / 2; pair++) begin
      pair_best[pair] = pick(lane_candidate[2*pair], lane_candidate[2*pair+1]);
    end
    for (int quad = 0; quad < ROW_ENTRIES / 4; quad++) begin
      quad_best[quad] = pick(pair_best[2*quad], pair_best[2*quad+1]);
    end
    row_best = pick(quad_best[0], quad_best[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_valid_q  <= 1'b0;
      wm_weight_q <= '0;
      wm_rank_q   <= '0;
    end else if (setup_q) begin
      wm_valid_q <= 1'b0;
    end else if (wm_e3_valid_q && row_best.valid
                 && (!wm_valid_q || (row_best.weight < wm_weight_q))) begin
      wm_valid_q  <= 1'b1;
      wm_weight_q <= row_best.weight;
      wm_rank_q   <= {wm_e3_row_q, LaneW'(ROW_ENTRIES - 1) - row_best.lane};
    end
  end

  // Mark: every select row has been counted when the first mark row gets here
  logic       [ROW_ENTRIES-1:0] mark_pc;
  leaf_type_e [ROW_ENTRIES-1:0] mark_types;

  always_comb begin
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      mark_pc[lane] = wm_valid_q && (e2_rank_q[lane] == wm_rank_q);
      for (int index = 0; index < N_PC; index++) begin
        mark_pc[lane] |= pc_valid_q[index] && (e2_rank_q[lane] == pc_rank_q[index]);
      end
      if (!e2_usable_q[lane]) mark_types[lane] = LEAF_FROZEN;
      else if (mark_pc[lane]) mark_types[lane] = LEAF_PC;
      else if (e2_rank_q[lane] >= rank_min_q) mark_types[lane] = LEAF_INFO;
      else mark_types[lane] = LEAF_FROZEN;
    end
  end

  // ===========================================================================
  // E3: map row write and rate-0 flags
  // ===========================================================================

  logic                              e3_valid_q;
  logic       [            RowW-1:0] e3_row_q;
  leaf_type_e [     ROW_ENTRIES-1:0] e3_types_q;
  logic       [     ROW_ENTRIES-1:0] e3_frozen;
  logic                              row_frozen;
  logic       [NMAX_LOG-1:HighStage] node_frozen_q;
  logic       [NMAX_LOG-1:HighStage] node_frozen;
  logic       [NMAX_LOG-1:HighStage] node_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q && (e2_pass_q == PASS_MARK);
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q && (e2_pass_q == PASS_MARK)) begin
      e3_row_q   <= e2_row_q;
      e3_types_q <= mark_types;
    end
  end

  always_comb begin
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      e3_frozen[lane] = e3_types_q[lane] == LEAF_FROZEN;
    end
  end

  assign row_frozen = &e3_frozen;

  for (genvar s = 1; s < HighStage; s++) begin : g_low_stage
    for (genvar node = 0; node < ROW_ENTRIES / 2; node++) begin : g_node
      if (node < (ROW_ENTRIES >> s)) begin : g_used
        assign build_map_wr_rate0_flags[s][node] = &e3_frozen[node*(1<<s)+:(1<<s)];
      end else begin : g_unused
        assign build_map_wr_rate0_flags[s][node] = 1'b0;
      end
    end
    assign build_map_wr_rate0_valid[s] = e3_valid_q;
  end

  // a high-stage node closes on the row whose low s - 3 bits are all ones
  for (genvar s = HighStage; s < NMAX_LOG; s++) begin : g_high_stage
    assign node_last[s] = &e3_row_q[s-LaneW-1:0];
    assign node_frozen[s] = row_frozen && ((e3_row_q[s-LaneW-1:0] == '0) || node_frozen_q[s]);
    assign build_map_wr_rate0_flags[s] = {{(ROW_ENTRIES / 2 - 1) {1'b0}}, node_frozen[s]};
    assign build_map_wr_rate0_valid[s] = e3_valid_q && node_last[s];
  end

  always_ff @(posedge clk) begin
    if (e3_valid_q) node_frozen_q <= node_frozen;
  end

  assign build_map_wr_valid   = e3_valid_q;
  assign build_map_wr_row     = e3_row_q;
  assign build_map_wr_types   = e3_types_q;
  assign build_construct_done = e3_valid_q && (e3_row_q == last_row);

endmodule

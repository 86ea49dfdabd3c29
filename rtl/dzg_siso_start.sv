// =============================================================================
// dzg_siso_start.sv : acquired stream starts and their fix-up
// =============================================================================

module dzg_siso_start
  import dzg_pkg::*;
#(
    parameter int BM_W = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  alg_e                                        cfg_alg,
    input  logic                                        cfg_first_of_code,
    input  logic        [          SEG_W-1:0]           cfg_s0,
    input  logic        [          SEG_W-1:0]           cfg_s1,
    input  logic                                        start_in_valid,
    input  logic                                        start_in_seg,
    input  logic                                        start_in_seg_first,
    input  logic signed [           BM_W-1:0]           start_in_bm_sys,
    input  logic signed [           BM_W-1:0]           start_in_bm_par,
    input  logic signed [           BM_W-1:0]           start_in_bm_both,
    input  nii_vec_t    [                1:0]           start_in_acq,
    input  logic                                        start_rd_valid,
    input  logic                                        start_rd_seg,
    input  logic        [$clog2(WIN_LEN)-1:0]           start_rd_pos,
    input  logic                                        start_rd_first_win,
    input  logic                                        start_rd_second_win,
    output logic                                        start_out_use,
    output logic        [         STATES-1:1][SM_W-1:0] start_out_metric,
    output logic                                        start_out_acq
);

  // dummy steps (L) and fixed-up stream metrics (J) per segment
  localparam int DummyLen = 6;
  localparam int FixLen = 9;
  localparam int FixW = $clog2(FixLen);
  // step inputs kept per reading segment, one per fix-up step
  localparam int BufLen = FixLen - 1;
  localparam int BufW = $clog2(BufLen);
  // Sequence cycles, counted from the first dummy issue. The last dummy
  // result is normalized into side entry 0 before the first fix-up issue
  // reads it, which costs one slot of the segment.
  localparam int DummyEnd = 2 * (DummyLen - 1);
  localparam int FixStart = DummyEnd + 4;
  localparam int SeqEnd = FixStart + 2 * (BufLen - 1);
  localparam int SeqW = $clog2(SeqEnd + 1);
  // issue to recursion output
  localparam int OutLat = 3;
  // read index of the step whose window pass output is stored for the next
  // dummy pass, alpha(S0 - 6) or beta(S0 + 6)
  localparam int AcqIndex = DummyLen;
  // position in a window, and read index over the first two windows
  localparam int PosW = $clog2(WIN_LEN);
  localparam int IndexW = PosW + 1;
  // read counter, saturating past the buffered reads
  localparam int CountW = $clog2(WIN_LEN);

  typedef struct packed {
    logic signed [BM_W-1:0] sys;
    logic signed [BM_W-1:0] par;
    logic signed [BM_W-1:0] both;
  } bm_t;

  typedef logic [STATES-1:1][SM_W-1:0] norm_vec_t;

  typedef struct packed {
    logic            valid;
    logic            seg;
    logic            boundary;
    logic [FixW-1:0] index;
  } tag_t;

  // ===========================================================================
  // Vector helpers
  // ===========================================================================

  function automatic norm_vec_t widen(input nii_vec_t vec);
    norm_vec_t norm;
    for (int s = 1; s < STATES; s++) begin
      norm[s] = SM_W'($signed(vec[s]));
    end
    return norm;
  endfunction

  function automatic norm_vec_t normalized(input sm_vec_t metric);
    norm_vec_t norm;
    for (int s = 1; s < STATES; s++) begin
      norm[s] = metric[s] - metric[0];
    end
    return norm;
  endfunction

  // ===========================================================================
  // Step inputs per reading segment
  // ===========================================================================

  // The first reads of a segment serve the other segment's dummy pass
  // (entries DummyLen - 1 down to 0) and their own segment's fix-up (entries
  // 0 up to BufLen - 1).
  logic [       1:0][CountW-1:0] read_count_q;
  logic [       1:0]             dummy_next_q;
  logic [CountW-1:0]             read_count;
  bm_t                           bm_in;
  bm_t  [       1:0][BufLen-1:0] buf_q;
  logic [       1:0]             trigger;

  assign bm_in = '{sys: start_in_bm_sys, par: start_in_bm_par, both: start_in_bm_both};

  always_comb begin
    if (start_in_seg_first) read_count = '0;
    else if (read_count_q[start_in_seg] == '1) read_count = '1;
    else read_count = read_count_q[start_in_seg] + CountW'(1);
  end

  // dummy_next_q marks that the next read of a segment is its last one for
  // the other segment's dummy pass. The pass begins with that read, taken
  // from the step input, and the flag keeps the count compare off the issue
  // path.
  always_comb begin
    for (int u = 0; u < 2; u++) begin
      trigger[u] = start_in_valid && (start_in_seg != 1'(u)) && !start_in_seg_first &&
          dummy_next_q[1-u];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
      dummy_next_q <= '0;
    end else if (start_in_valid) begin
      read_count_q[start_in_seg] <= read_count;
      dummy_next_q[start_in_seg] <= (read_count == CountW'(DummyLen - 2));
    end
  end

  always_ff @(posedge clk) begin
    if (start_in_valid && (read_count < CountW'(BufLen))) begin
      buf_q[start_in_seg][BufW'(read_count)] <= bm_in;
    end
  end

  // ===========================================================================
  // Sequence per acquiring segment
  // ===========================================================================

  // Segment 1 acquires alpha(S0) over segment 0's first reads and segment 0
  // acquires beta(S0) over segment 1's. The two segments read on cycles of
  // opposite parity, so their sequences never issue together.
  norm_vec_t [1:0][FixLen-1:0] side_q;
  logic      [1:0][  SeqW-1:0] seq_q;
  logic      [1:0]             dummy_issue;
  logic      [1:0]             fix_issue;
  logic      [1:0]             issue;
  logic      [1:0]             issue_first;
  norm_vec_t [1:0]             issue_start;
  bm_t       [1:0]             issue_bm;
  tag_t      [1:0]             issue_tag;
  logic      [1:0][  BufW-1:0] dummy_entry;
  logic      [1:0][  BufW-1:0] fix_entry;

  // The dummy pass starts from the stored vector and the fix-up from side
  // entry 0, both through start_q, so the recursion input has the stream's
  // two-way select. The last dummy step writes the acquired start, as a
  // boundary vector, to entry 0, and fix-up step j writes entry j + 1.
  always_comb begin
    for (int u = 0; u < 2; u++) begin
      dummy_issue[u] = trigger[u] ||
          ((seq_q[u] != '0) && !seq_q[u][0] && (seq_q[u] <= SeqW'(DummyEnd)));
      fix_issue[u] = (seq_q[u] >= SeqW'(FixStart)) && !seq_q[u][0];
      issue[u] = dummy_issue[u] || fix_issue[u];
      issue_first[u] = trigger[u] || (seq_q[u] == SeqW'(FixStart));
      dummy_entry[u] = BufW'(DummyLen - 1) - BufW'(seq_q[u] >> 1);
      fix_entry[u] = BufW'((seq_q[u] - SeqW'(FixStart)) >> 1);

      if (fix_issue[u]) issue_start[u] = side_q[u][0];
      else if (cfg_first_of_code) issue_start[u] = '0;
      else issue_start[u] = widen(start_in_acq[u]);

      if (trigger[u]) issue_bm[u] = bm_in;
      else if (dummy_issue[u]) issue_bm[u] = buf_q[1-u][dummy_entry[u]];
      else issue_bm[u] = buf_q[u][fix_entry[u]];

      issue_tag[u].valid = (dummy_issue[u] && (seq_q[u] == SeqW'(DummyEnd))) || fix_issue[u];
      issue_tag[u].seg = 1'(u);
      issue_tag[u].boundary = !fix_issue[u];
      issue_tag[u].index = fix_issue[u] ? FixW'(fix_entry[u]) + FixW'(1) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else begin
      for (int u = 0; u < 2; u++) begin
        if (trigger[u]) seq_q[u] <= SeqW'(1);
        else if (seq_q[u] == SeqW'(SeqEnd)) seq_q[u] <= '0;
        else if (seq_q[u] != '0) seq_q[u] <= seq_q[u] + SeqW'(1);
      end
    end
  end

  // ===========================================================================
  // Recursion inputs
  // ===========================================================================

  logic      in_valid_q;
  logic      in_seg_q;
  logic      in_first_q;
  norm_vec_t start_q;
  bm_t       bm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_seg_q   <= 1'b0;
      in_first_q <= 1'b0;
    end else begin
      in_valid_q <= |issue;
      in_seg_q   <= issue[1];
      in_first_q <= |(issue & issue_first);
    end
  end

  always_ff @(posedge clk) begin
    if (|(issue & issue_first)) begin
      start_q <= issue[1] ? issue_start[1] : issue_start[0];
    end
    if (|issue) begin
      bm_q <= issue[1] ? issue_bm[1] : issue_bm[0];
    end
  end

  // ===========================================================================
  // Dummy and fix-up recursion
  // ===========================================================================

  // Segment 0 runs beta downward and segment 1 alpha upward, as their streams
  logic    acs_valid_out;
  sm_vec_t acs_metric_out;
  sm_vec_t acs_metric_in;

  assign acs_metric_in = in_first_q ? {start_q, SM_W'(0)} : acs_metric_out;

  dzg_siso_acs #(
      .BM_W(BM_W)
  ) u_acs (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_alg        (cfg_alg),
      .acs_in_valid   (in_valid_q),
      .acs_in_backward(!in_seg_q),
      .acs_in_metric  (acs_metric_in),
      .acs_in_bm_sys  (bm_q.sys),
      .acs_in_bm_par  (bm_q.par),
      .acs_in_bm_both (bm_q.both),
      .acs_out_valid  (acs_valid_out),
      .acs_out_metric (acs_metric_out)
  );

  // ===========================================================================
  // Side buffer writes
  // ===========================================================================

  tag_t [OutLat:1] tag_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_d <= '0;
    end else begin
      tag_d[1] <= issue[1] ? issue_tag[1] : issue_tag[0];
      for (int stage = 2; stage <= OutLat; stage++) begin
        tag_d[stage] <= tag_d[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_d[OutLat].valid && acs_valid_out) begin
      if (tag_d[OutLat].boundary) begin
        side_q[tag_d[OutLat].seg][tag_d[OutLat].index] <= widen(boundary_of(acs_metric_out));
      end else begin
        side_q[tag_d[OutLat].seg][tag_d[OutLat].index] <= normalized(acs_metric_out);
      end
    end
  end

  // ===========================================================================
  // Side buffer read, beside the LIFO read
  // ===========================================================================

  // Read index j counts the steps of a segment in read order. A step of the
  // first window uses the fix-up only when that window has 16 steps, because
  // a shorter first window is popped before its entries are ready.
  logic [       1:0][PosW-1:0] first_len_m1;
  logic [IndexW-1:0]           rd_index;
  logic                        rd_indexed;
  logic                        rd_use;
  logic                        rd_acq;

  always_comb begin
    first_len_m1[0] = PosW'(cfg_s0 - SEG_W'(1));
    first_len_m1[1] = PosW'(cfg_s1 - SEG_W'(1));
    if (start_rd_first_win) rd_index = IndexW'(start_rd_pos);
    else rd_index = IndexW'(first_len_m1[start_rd_seg]) + IndexW'(1) + IndexW'(start_rd_pos);
    rd_indexed = start_rd_valid && (start_rd_first_win || start_rd_second_win);
    rd_use = rd_indexed && (rd_index < IndexW'(FixLen)) &&
        !(start_rd_first_win && (first_len_m1[start_rd_seg] != '1));
    rd_acq = rd_indexed && (rd_index == IndexW'(AcqIndex));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_out_use <= 1'b0;
      start_out_acq <= 1'b0;
    end else begin
      start_out_use <= rd_use;
      start_out_acq <= rd_acq;
    end
  end

  // entry select without an index past the nine entries
  norm_vec_t rd_side;

  always_comb begin
    rd_side = '0;
    for (int j = 0; j < FixLen; j++) begin
      if (rd_index == IndexW'(j)) rd_side = side_q[start_rd_seg][j];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_use) begin
      start_out_metric <= rd_side;
    end
  end

endmodule
